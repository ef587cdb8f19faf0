`verilator_config
// Lint waivers. Each names its rule, its file and its reason.
// omr_top: of a received ACK, NAK or Read response header, the requester side (ACK handling,
// Read response placement) uses only the QPN, opcode, PSN, syndrome, MSN and payload length: a
// response is matched to its WQE and placed by its PSN (Transport, "RDMA Read, requester"), and
// its flags, remote address, key, length, immediate, source addresses, port and VLAN tag are not
// checked. These RX parser response-header outputs are left open; every other pin of the
// response stream, the payload included, is connected.
lint_off -rule PINCONNECTEMPTY -file "*rtl/omr_top.v" -match "*'m_rxrsp_hdr_ack_req'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/omr_top.v" -match "*'m_rxrsp_hdr_solicited'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/omr_top.v" -match "*'m_rxrsp_hdr_raddr'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/omr_top.v" -match "*'m_rxrsp_hdr_key'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/omr_top.v" -match "*'m_rxrsp_hdr_msg_len'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/omr_top.v" -match "*'m_rxrsp_hdr_imm'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/omr_top.v" -match "*'m_rxrsp_hdr_smac'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/omr_top.v" -match "*'m_rxrsp_hdr_sip'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/omr_top.v" -match "*'m_rxrsp_hdr_sport'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/omr_top.v" -match "*'m_rxrsp_hdr_vlan_en'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/omr_top.v" -match "*'m_rxrsp_hdr_vlan_tci'*"
// omr_clock_gate: the enable latch of the behavioural clock gate is intended (transparent while
// clk is low, then ANDed with clk), as in an integrated clock-gate cell.
lint_off -rule LATCH -file "*rtl/common/omr_clock_gate.v" -match "*en_latched*"
// ICGx1_ASAP7_75t_R: simulation model of the ASAP7 clock-gate cell, the same intended latch.
lint_off -rule LATCH -file "*rtl/common/asap7/ICGx1_ASAP7_75t_R.v" -match "*iq*"
