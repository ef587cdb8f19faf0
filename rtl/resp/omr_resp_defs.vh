// omr_resp_defs.vh: record layouts inside the responder (rtl/resp). Included after omr_defs.vh.
`ifndef OMR_RESP_DEFS_VH
`define OMR_RESP_DEFS_VH

// Responder state: the fields of context words 10, 12, 13 and 14 (the responder's own words).
// This is what the forwarding table holds and what the responder writes back.
`define OMR_RS_EPSN_LSB 0          // 24
`define OMR_RS_RMSN_LSB 24         // 24
`define OMR_RS_RQ_CI_LSB 48        // 16
`define OMR_RS_ACK_PEND_LSB 64     // 8
`define OMR_RS_NAK_SENT_LSB 72     // 1
`define OMR_RS_RECV_OFF_LSB 73     // 32
`define OMR_RS_BITMAP_LSB 105      // 128
`define OMR_RS_MSG_STATE_LSB 233   // 2: open message (OMR_MSG_*)
`define OMR_RS_REFUSED_LSB 235     // 1: a request was refused, no accept at epsn since
`define OMR_RS_RWQE_VALID_LSB 236  // 1: a receive WQE slot is bound to the open Send message
`define OMR_RS_RWQE_SLOT_LSB 237   // 4: that slot
`define OMR_RS_RSP_ERR_LSB 241     // 1: a scatter write of the QP failed; packets are dropped
`define OMR_RS_W 242

// Context fields the responder reads but does not write (words 0, 1, 2, 5, 11)
`define OMR_CI_STATE_LSB 0         // 3
`define OMR_CI_RETX_LSB 3          // 1
`define OMR_CI_VLAN_EN_LSB 4       // 1
`define OMR_CI_VLAN_TCI_LSB 5      // 16
`define OMR_CI_MIN_RNR_LSB 21      // 5
`define OMR_CI_DMAC_LSB 26         // 48
`define OMR_CI_SPORT_LSB 74        // 16
`define OMR_CI_DIP_LSB 90          // 32
`define OMR_CI_RQPN_LSB 122        // 24
`define OMR_CI_DSCP_LSB 146        // 6
`define OMR_CI_RCQ_LSB 152         // 16
`define OMR_CI_RQ_PI_LSB 168       // 16
`define OMR_CI_MTU_LSB 184         // 3: MTU code (MTU = 128 << code)
`define OMR_CI_RQ_BASE_LSB 187     // 48: receive queue ring base
`define OMR_CI_RQ_LOG_LSB 235      // 4: log2 of the ring size in segments
`define OMR_CI_W 239

// Slot header: what the processing pipeline needs of a received header (or an ACK timer entry);
// the QPN (QPN_W bits) sits above the fixed fields at OMR_SH_QPN_LSB
`define OMR_SH_TIMER_LSB 0         // 1: internal entry, no packet (kind in the opcode field)
`define OMR_SH_OPCODE_LSB 1        // 8
`define OMR_SH_PSN_LSB 9           // 24
`define OMR_SH_ACKREQ_LSB 33       // 1
`define OMR_SH_RADDR_LSB 34        // 48
`define OMR_SH_MSG_LEN_LSB 82      // 32
`define OMR_SH_IMM_LSB 114         // 32
`define OMR_SH_PLEN_LSB 146        // 13
`define OMR_SH_RADDR_HI_LSB 159    // 1: remote address bits 63:48 not zero
`define OMR_SH_QPN_LSB 160
`define OMR_SH_FIXED_W 160

// Internal entry kinds (opcode field of an entry with OMR_SH_TIMER set)
`define OMR_RESP_INT_ACK 8'h00     // ACK coalescing timer expired
`define OMR_RESP_INT_SERR 8'h01    // a scatter write of the QP had an error response
`define OMR_RESP_INT_CHK 8'h02     // check of a receive-WQE slot the QP owns (slot in the PSN)

// Receive CQE request record (responder to its completion stage): kind bits, CQE fields, the
// receive-WQE slot that supplies wr_id and wqe_idx, and the scatter-error mark of its entry
`define OMR_RC_EMIT_LSB 0          // 1: write a CQE (else only the slot's release)
`define OMR_RC_ERR_LSB 1           // 1: a scatter write of the QP failed (the intake's mark)
`define OMR_RC_FREE_LSB 2          // 1: free the slot after the CQE
`define OMR_RC_SLOT_LSB 3          // 4
`define OMR_RC_OP_LSB 7            // 8
`define OMR_RC_STATUS_LSB 15       // 8
`define OMR_RC_FLAGS_LSB 23        // 8
`define OMR_RC_IMM_LSB 31          // 32
`define OMR_RC_BYTE_LEN_LSB 63     // 32
`define OMR_RC_CQN_LSB 95          // 16
`define OMR_RC_QPN_LSB 111         // QPN_W bits above the fixed fields
`define OMR_RC_FIXED_W 111

// Placement action record (responder to its placement stage)
`define OMR_ACT_KIND_W 2
`define OMR_ACT_DISCARD 2'd0       // consume the payload beats
`define OMR_ACT_WRITE 2'd1         // one write at the packet's own address
`define OMR_ACT_SEND 2'd2          // walk the receive WQE's SGEs from the message position
`define OMR_ACT_MARK 2'd3          // no payload: only the CQE sequence mark

`endif
