rtl/checkers/mtr_fifo_chk.sv
