# iw_spi_shift with SCLK, CS_n and the frame reset as free inputs (multiclock): unbounded
# proof (abc pdr, every failing assertion reported) and reachability of its covers. The
# wrapper's step flops (clocked by fv_gclk) become global-clock flops.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 100
multiclock on

[engines]
prove: abc --keep-going pdr
cover: smtbmc yices

[script]
read_slang --std 1800-2017 -I . iw_spi_shift.v iw_spi_shift_fv.sv --top iw_spi_shift_fv
prep -top iw_spi_shift_fv
select -assert-min 1 w:fv_gclk %co1:+[CLK] w:fv_gclk %d
formalff -clk2ff w:fv_gclk %co1:+[CLK] w:fv_gclk %d
select -assert-none w:fv_gclk %co1:+[CLK] w:fv_gclk %d

[files]
../../rtl/imp_watch_defs.vh
../../rtl/iw_spi_shift.v
iw_spi_shift_fv.sv
