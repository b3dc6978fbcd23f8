`verilator_config

// link_op_class reads only the class bits of its opcode argument
lint_off -rule UNUSEDSIGNAL -file "*dcb_pkg.sv" -match "*function variable are not used: 'opcode'*"

// The register header check builds dcb_regs alone, and these package
// constants serve only the other units.
lint_off -rule UNUSEDPARAM -file "*dcb_pkg.sv" -match "*not used: 'TRACKER_DEPTH_DEFAULT'"
lint_off -rule UNUSEDPARAM -file "*dcb_pkg.sv" -match "*not used: 'FILTER_SETS_DEFAULT'"
lint_off -rule UNUSEDPARAM -file "*dcb_pkg.sv" -match "*not used: 'PA_WIDTH_DEFAULT'"
lint_off -rule UNUSEDPARAM -file "*dcb_pkg.sv" -match "*not used: 'FILTER_WAYS'"
lint_off -rule UNUSEDPARAM -file "*dcb_pkg.sv" -match "*not used: 'SNOOP_BACKINV_FLOOR'"
lint_off -rule UNUSEDPARAM -file "*dcb_pkg.sv" -match "*not used: 'TX_DATA_DEPTH'"
lint_off -rule UNUSEDPARAM -file "*dcb_pkg.sv" -match "*not used: 'IN_SNOOP_FLOOR_DEFAULT'"
lint_off -rule UNUSEDPARAM -file "*dcb_pkg.sv" -match "*not used: 'NUM_GEN'"
lint_off -rule UNUSEDPARAM -file "*dcb_pkg.sv" -match "*not used: 'FAB_REQ_OP_W'"
lint_off -rule UNUSEDPARAM -file "*dcb_pkg.sv" -match "*not used: 'FAB_SNP_OP_W'"
lint_off -rule UNUSEDPARAM -file "*dcb_pkg.sv" -match "*not used: 'FAB_RSP_OP_W'"
lint_off -rule UNUSEDPARAM -file "*dcb_pkg.sv" -match "*not used: 'CRD_RET_W'"
lint_off -rule UNUSEDPARAM -file "*dcb_pkg.sv" -match "*not used: 'SYNC_PATTERN'"
lint_off -rule UNUSEDPARAM -file "*dcb_pkg.sv" -match "*not used: 'MAX_DATA_PER_HDR'"
lint_off -rule UNUSEDPARAM -file "*dcb_pkg.sv" -match "*not used: 'COMPACT_LINE_W'"
lint_off -rule UNUSEDPARAM -file "*dcb_pkg.sv" -match "*not used: 'SCRAMBLE_SEED'"
lint_off -rule UNUSEDPARAM -file "*dcb_pkg.sv" -match "*not used: 'NUM_MARKS'"
lint_off -rule UNUSEDPARAM -file "*dcb_pkg.sv" -match "*not used: 'RX_LOST_W'"
lint_off -rule UNUSEDPARAM -file "*dcb_pkg.sv" -match "*not used: 'TX_LOST_W'"
lint_off -rule UNUSEDPARAM -file "*dcb_pkg.sv" -match "*not used: 'FILTER_LOST_W'"
lint_off -rule UNUSEDPARAM -file "*dcb_pkg.sv" -match "*not used: 'OUT_LOST_W'"
lint_off -rule UNUSEDPARAM -file "*dcb_pkg.sv" -match "*not used: 'IN_LOST_W'"
