`verilator_config
// Lint waivers. Each names its rule, its file and its reason.
// omr_top: the requester ACK handling uses only the opcode, PSN, QPN and syndrome of received
// responses until RDMA Read responses are built; the other header fields and the payload data
// of the rxrsp stream are left open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/omr_top.v" -match "*'m_rxrsp_*"
// omr_top: context cache client 3 (completion unit) is reserved for the error flush, which is
// not built yet; its response and ready bits are unused.
lint_off -rule UNUSEDSIGNAL -file "*rtl/omr_top.v" -match "*'ctx_r*'[*"
// omr_top: the TX frame builder's read-response path has no driver until RDMA Read is built.
lint_off -rule UNUSEDSIGNAL -file "*rtl/omr_top.v" -match "*'rdrsp_*"
// omr_clock_gate: the enable latch of the behavioural clock gate is intended (transparent while
// clk is low, then ANDed with clk), as in an integrated clock-gate cell.
lint_off -rule LATCH -file "*rtl/common/omr_clock_gate.v" -match "*en_latched*"
// ICGx1_ASAP7_75t_R: simulation model of the ASAP7 clock-gate cell, the same intended latch.
lint_off -rule LATCH -file "*rtl/common/asap7/ICGx1_ASAP7_75t_R.v" -match "*iq*"
