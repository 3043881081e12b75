[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang --top fv_cmd_queue qs_pkg.sv qs_fifo.sv qs_cmd_queue.sv fv_cmd_queue.sv
prep -flatten -top fv_cmd_queue

[files]
rtl/pkg/qs_pkg.sv
rtl/common/qs_fifo.sv
rtl/subch/qs_cmd_queue.sv
dv/formal/fv_cmd_queue.sv
