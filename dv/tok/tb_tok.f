dv/checkers/etm_tok_chk.sv
dv/tok/tb_tok.sv
