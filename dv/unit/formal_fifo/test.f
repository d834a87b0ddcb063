rtl/common/cdm_fifo.sv
dv/unit/formal_fifo/tb.sv
