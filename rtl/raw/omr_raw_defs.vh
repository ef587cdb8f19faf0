// Encodings of the raw-queue RX steering (rtl/raw): frame classes and the register-side word
// addresses (raw steering document, "Classification" and "Register-side port").
`ifndef OMR_RAW_DEFS_VH
`define OMR_RAW_DEFS_VH

// Header record: the frame's first bytes the unit reads (18 + 60 + 4: tagged, 60-byte IPv4
// header, ports)
`define OMR_RAW_HDR_BYTES 82

// Frame class (m_steer_class)
`define OMR_RAW_CLASS_W 3
`define OMR_RAW_CLASS_TRANSPORT 3'd0  // this protocol: to the transport checks
`define OMR_RAW_CLASS_DROP 3'd1       // MAC error or too long: dropped by the RX parser
`define OMR_RAW_CLASS_L2 3'd2         // not IPv4: raw queue 0
`define OMR_RAW_CLASS_IPV4 3'd3       // IPv4 without ports: 2-tuple hash
`define OMR_RAW_CLASS_IPV4_TCP 3'd4   // IPv4 TCP: 4-tuple hash
`define OMR_RAW_CLASS_IPV4_UDP 3'd5   // IPv4 UDP, not the transport port: 4-tuple hash

// Register-side word addresses
`define OMR_RAW_ADDR_W 6
`define OMR_RAW_KEY_W 320             // secret key bits
`define OMR_RAW_KEY_WORDS 10          // key words at addresses 0 to 9
`define OMR_RAW_ADDR_COMMIT 6'd16     // write: commit; read: bit 0 commit in progress
`define OMR_RAW_ADDR_TBL 6'd32        // table word j at 32 + j, four entries per word
`define OMR_RAW_TBL_PER_WORD 4
`define OMR_RAW_TBL_LANE_W 8          // entry 4j + i in bits 8i + QUEUE_W - 1 to 8i

`endif
