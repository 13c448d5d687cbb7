`verilator_config

// The last macro column is wider than the data, so its top output bits are never read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/iol_ram_sp.v" -match "*'row_rdata'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/iol_ram_1r1w.v" -match "*'row_rd_data'*"

// The reset synchronizer's last flop drives the asynchronous resets of the design by intent.
lint_off -rule SYNCASYNCNET -file "*rtl/common/iol_sync.v" -match "*u_rst_sync*"

// The checkpoint writer is not built, so nothing reads the checkpoint rate register.
lint_off -rule PINCONNECTEMPTY -file "*rtl/iol_top.v" -match "*'reg_ckpt_rate'*"
