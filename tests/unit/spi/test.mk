TESTS += spi
spi_TOP  := tb_spi
spi_VSRC := rtl/iw_sync.v rtl/iw_rst_mux.v rtl/iw_rst_sync.v rtl/iw_spi_shift.v rtl/iw_spi_port.v \
            verif/checkers/iw_spi_shift_chk.sv verif/checkers/iw_spi_port_chk.sv \
            tests/unit/spi/tb_spi.sv
spi_CSRC := tests/unit/spi/tb_spi.cpp
