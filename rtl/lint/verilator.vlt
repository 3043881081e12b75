`verilator_config

// the package holds the shared definitions of every unit, so an instance never uses all of them
lint_off -rule UNUSEDPARAM -file "rtl/pkg/qs_pkg.sv"

// the last stage of the reset synchronizer is the asynchronous reset of the block, by design
lint_off -rule SYNCASYNCNET -file "rtl/common/qs_reset_sync.sv"

// slot bookkeeping read only by the bound checker
lint_off -rule UNUSEDSIGNAL -file "rtl/host/qs_host_wbuf.sv" -match "*'free_map'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/host/qs_host_wbuf.sv" -match "*'slot_store'*"
