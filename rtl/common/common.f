rtl/common/crz_fifo.sv
rtl/common/crz_fifo_checker.sv
