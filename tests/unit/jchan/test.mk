TESTS += jchan
jchan_TOP  := tb_jchan
jchan_VSRC := rtl/iw_sync.v rtl/iw_rst_mux.v rtl/iw_rst_sync.v rtl/iw_jchan_tck.v rtl/iw_jchan_sys.v \
              verif/checkers/iw_jchan_tck_chk.sv verif/checkers/iw_jchan_sys_chk.sv \
              tests/unit/jchan/tb_jchan.sv
jchan_CSRC := tests/unit/jchan/tb_jchan.cpp
