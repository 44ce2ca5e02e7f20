verif/checkers/it_capture_chk.sv
verif/checkers/it_readout_chk.sv
verif/checkers/it_ram_arb_chk.sv
verif/checkers/imp_trace_chk.sv
