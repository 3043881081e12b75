[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top fv_rh_tracker qs_pkg.sv qs_ram_1r1w.sv qs_rh_tracker.sv fv_rh_tracker.sv
prep -top fv_rh_tracker

[files]
rtl/pkg/qs_pkg.sv
rtl/common/qs_ram_1r1w.sv
rtl/subch/qs_rh_tracker.sv
dv/formal/fv_rh_tracker.sv
