// omr_defs.vh: shared definitions of Omaha-RNIC.
// Named widths, wire-format field offsets, opcodes, data-structure field positions, encodings,
// states, DMA client indices and counter event indices. Every unit, the reference model and the
// tests take their constants from here. The specification (Transport,
// Data structures, Architecture) defines the meaning of every item.
// Plain Verilog-2005 text macros; included once per compilation unit.
`ifndef OMR_DEFS_VH
`define OMR_DEFS_VH

// ---------------------------------------------------------------------------------------------
// Configurations (top-level parameter CONFIG)
// ---------------------------------------------------------------------------------------------
`define OMR_CFG_ENCLOSURE_100G 0
`define OMR_CFG_BOOT_25G 1
// Select a per-configuration value: `OMR_CFG_SEL(CONFIG, enclosure value, boot value)
`define OMR_CFG_SEL(cfg, enc, boot) (((cfg) == `OMR_CFG_BOOT_25G) ? (boot) : (enc))

// ---------------------------------------------------------------------------------------------
// Fixed widths
// ---------------------------------------------------------------------------------------------
`define OMR_ADDR_W 48          // AXI4 and DMA byte address
`define OMR_AXIL_ADDR_W 32     // AXI4-Lite byte address
`define OMR_AXIL_DATA_W 32
`define OMR_QPN_FIELD_W 24     // QPN field on the wire and in CQEs
`define OMR_PSN_W 24
`define OMR_MSN_W 24
`define OMR_KEY_W 32
`define OMR_IMM_W 32
`define OMR_MSG_LEN_W 32       // message length field; messages up to 2 GB (2^31 bytes)
`define OMR_PKT_LEN_W 13       // payload bytes in one packet, 0..4096
`define OMR_DMA_LEN_W 13       // bytes in one DMA client request, 1..4096
`define OMR_DMA_TAG_W 8        // client tag carried through the DMA engine
`define OMR_CTX_TAG_W 8        // client tag carried through the context cache
`define OMR_SEG_BYTES 64       // WQE segment size
`define OMR_SEG_W 512          // WQE segment width (independent of the datapath width)
`define OMR_SEG_IDX_W 16       // send/receive queue index, counted in 64-byte segments
`define OMR_CQN_W 16           // CQ number field
`define OMR_CQ_IDX_W 16        // CQ producer/consumer index
`define OMR_WRID_W 64
`define OMR_MAC_W 48
`define OMR_IP_W 32
`define OMR_VLAN_TCI_W 16
`define OMR_UDP_PORT_W 16
`define OMR_SYND_W 8
`define OMR_OPCODE_W 8
`define OMR_NUM_IRQ 8
`define OMR_RX_DROP_W 4        // RX drop reason code

// ---------------------------------------------------------------------------------------------
// Wire format (Transport, Frame layout). Byte offsets from the first byte of the Ethernet frame
// (destination MAC); the MAC adds preamble and FCS. Multi-byte fields are big-endian on the wire.
// ---------------------------------------------------------------------------------------------
`define OMR_ETH_HDR_BYTES 14
`define OMR_VLAN_TAG_BYTES 4
`define OMR_IPV4_HDR_BYTES 20
`define OMR_UDP_HDR_BYTES 8
`define OMR_BTH_BYTES 32       // transport header
`define OMR_CRC_BYTES 4        // CRC-32 trailer, after the payload
`define OMR_HDR_BYTES_NOVLAN 74
`define OMR_HDR_BYTES_VLAN 78
`define OMR_ETHERTYPE_IPV4 16'h0800
`define OMR_ETHERTYPE_VLAN 16'h8100
`define OMR_IP_PROTO_UDP 8'd17
`define OMR_IP_TTL 8'd64
`define OMR_IP_FLAGS_DF 16'h4000
`define OMR_UDP_DPORT_RESET 16'h4D52   // reset value of the UDP destination port register
`define OMR_UDP_SPORT_BASE 16'hC000    // source port = base | QPN[13:0] unless set in context

// Transport header (32 bytes), byte offsets from its first byte
`define OMR_BTH_OFF_OPCODE 0       // [7:0]
`define OMR_BTH_OFF_PSN 1          // 3 bytes
`define OMR_BTH_OFF_FLAGS 4        // [7] ack request, [6] solicited event, [5:0] reserved
`define OMR_BTH_OFF_DQPN 5         // 3 bytes, destination QPN
`define OMR_BTH_OFF_SYND 8         // ACK/NAK syndrome (ACK opcode), 0 otherwise
`define OMR_BTH_OFF_MSN 9          // 3 bytes, message sequence number
`define OMR_BTH_OFF_RADDR 12       // 8 bytes, remote address (Write, Read request) or offset
`define OMR_BTH_OFF_KEY 20         // 4 bytes, remote key
`define OMR_BTH_OFF_LEN 24         // 4 bytes, message length (DMA length)
`define OMR_BTH_OFF_IMM 28         // 4 bytes, immediate data
`define OMR_BTH_FLAG_ACKREQ 7
`define OMR_BTH_FLAG_SOLICITED 6

// Opcodes
`define OMR_OP_WRITE_FIRST 8'h00
`define OMR_OP_WRITE_MIDDLE 8'h01
`define OMR_OP_WRITE_LAST 8'h02
`define OMR_OP_WRITE_LAST_IMM 8'h03
`define OMR_OP_WRITE_ONLY 8'h04
`define OMR_OP_WRITE_ONLY_IMM 8'h05
`define OMR_OP_SEND_FIRST 8'h08
`define OMR_OP_SEND_MIDDLE 8'h09
`define OMR_OP_SEND_LAST 8'h0A
`define OMR_OP_SEND_LAST_IMM 8'h0B
`define OMR_OP_SEND_ONLY 8'h0C
`define OMR_OP_SEND_ONLY_IMM 8'h0D
`define OMR_OP_READ_REQ 8'h10
`define OMR_OP_READ_RESP_FIRST 8'h11
`define OMR_OP_READ_RESP_MIDDLE 8'h12
`define OMR_OP_READ_RESP_LAST 8'h13
`define OMR_OP_READ_RESP_ONLY 8'h14
`define OMR_OP_ACK 8'h18
// Opcode classes: opcode[7:3]
`define OMR_OPC_WRITE 5'h00
`define OMR_OPC_SEND 5'h01
`define OMR_OPC_READ 5'h02
`define OMR_OPC_ACK 5'h03

// ACK/NAK syndrome: [7:5] kind, [4:0] value
`define OMR_SYND_KIND_ACK 3'b000       // value: reserved (0)
`define OMR_SYND_KIND_RNR 3'b001       // value: RNR timer code
`define OMR_SYND_KIND_NAK 3'b011       // value: NAK code below
`define OMR_NAK_PSN_SEQ 5'd0
`define OMR_NAK_INV_REQ 5'd1
`define OMR_NAK_REM_ACCESS 5'd2
`define OMR_NAK_REM_OP 5'd3

// ---------------------------------------------------------------------------------------------
// QP states, retransmission modes, MTU codes
// ---------------------------------------------------------------------------------------------
`define OMR_QPS_W 3
`define OMR_QPS_RESET 3'd0
`define OMR_QPS_INIT 3'd1
`define OMR_QPS_RTS 3'd2
`define OMR_QPS_ERROR 3'd3
`define OMR_RETX_GBN 1'b0
`define OMR_RETX_SR 1'b1
`define OMR_RETX_TICK_MIN 4     // shortest timer-wheel tick in cycles (0 stops the wheel)
`define OMR_MTU_CODE_W 3       // MTU bytes = 128 << code
`define OMR_MTU_256 3'd1
`define OMR_MTU_512 3'd2
`define OMR_MTU_1024 3'd3
`define OMR_MTU_2048 3'd4
`define OMR_MTU_4096 3'd5
`define OMR_NUM_CLASSES 4
`define OMR_CLASS_W 2

// ---------------------------------------------------------------------------------------------
// Send WQE (Data structures). Little-endian in DRAM; byte b of a 64-byte segment is bits
// [8b+7:8b] of the 512-bit segment word. Control segment fields (bit offsets in segment 0):
// ---------------------------------------------------------------------------------------------
`define OMR_WQE_OP_LSB 0           // [7:0] WQE opcode
`define OMR_WQE_FLAGS_LSB 8        // [15:8] flags
`define OMR_WQE_NSGE_LSB 16        // [23:16] number of SGEs, 0..16
`define OMR_WQE_NSEG_LSB 24        // [31:24] segments in this WQE, 1..5
`define OMR_WQE_LEN_LSB 32         // [63:32] total length in bytes (sum of SGE lengths)
`define OMR_WQE_RADDR_LSB 64       // [127:64] remote address
`define OMR_WQE_RKEY_LSB 128       // [159:128] remote key
`define OMR_WQE_IMM_LSB 160        // [191:160] immediate data
`define OMR_WQE_WRID_LSB 192       // [255:192] work request ID, returned in the CQE
`define OMR_WQE_SGE0_LSB 256       // two SGEs in the control segment, 128 bits each
`define OMR_WQE_SGES_IN_CTRL 2
`define OMR_WQE_SGES_IN_EXT 4      // SGEs in each extension segment
`define OMR_WQE_MAX_SGE 16
`define OMR_WQE_MAX_SEG 5
// SGE (16 bytes): [63:0] address, [95:64] length, [127:96] local key
`define OMR_SGE_W 128
`define OMR_SGE_ADDR_LSB 0
`define OMR_SGE_LEN_LSB 64
`define OMR_SGE_LKEY_LSB 96
// WQE opcodes
`define OMR_WQE_OP_W 8
`define OMR_WQE_OP_WRITE 8'd0
`define OMR_WQE_OP_WRITE_IMM 8'd1
`define OMR_WQE_OP_SEND 8'd2
`define OMR_WQE_OP_SEND_IMM 8'd3
`define OMR_WQE_OP_READ 8'd4
// WQE flags
`define OMR_WQE_FLAG_SIGNALED 0    // write a send CQE on completion
`define OMR_WQE_FLAG_SOLICITED 1
`define OMR_WQE_FLAG_FENCE 2
// A receive WQE has the same layout; opcode, length, raddr, rkey and imm are ignored.

// ---------------------------------------------------------------------------------------------
// CQE (32 bytes, little-endian). Bit offsets.
// ---------------------------------------------------------------------------------------------
`define OMR_CQE_BYTES 32
`define OMR_CQE_W 256
`define OMR_CQE_WRID_LSB 0         // [63:0]
`define OMR_CQE_BYTELEN_LSB 64     // [95:64]
`define OMR_CQE_IMM_LSB 96         // [127:96]
`define OMR_CQE_QPN_LSB 128        // [151:128]
`define OMR_CQE_OP_LSB 152         // [159:152] CQE opcode
`define OMR_CQE_STATUS_LSB 160     // [167:160]
`define OMR_CQE_FLAGS_LSB 168      // [175:168]: [0] immediate valid, [1] receive side
`define OMR_CQE_WQEIDX_LSB 176     // [191:176] SQ/RQ segment index of the WQE
`define OMR_CQE_OWNER_LSB 248      // [248] owner (phase) bit, flips on each pass of the ring
`define OMR_CQE_FLAG_IMM 0
`define OMR_CQE_FLAG_RECV 1
`define OMR_CQE_FLAG_UNREAD 2      // error CQE for WQEs not read: completes every WQE before wqe_idx
// CQE opcodes
`define OMR_CQE_OP_WRITE 8'd0
`define OMR_CQE_OP_SEND 8'd2
`define OMR_CQE_OP_READ 8'd4
`define OMR_CQE_OP_RECV 8'd8
`define OMR_CQE_OP_RECV_IMM 8'd9
`define OMR_CQE_OP_RECV_WRITE_IMM 8'd10
`define OMR_CQE_OP_UNREAD 8'hFF    // opcode of a CQE with OMR_CQE_FLAG_UNREAD (WQE not read)
// CQE status codes
`define OMR_CQS_W 8
`define OMR_CQS_SUCCESS 8'd0
`define OMR_CQS_LOC_LEN_ERR 8'd1
`define OMR_CQS_LOC_PROT_ERR 8'd2
`define OMR_CQS_WR_FLUSH_ERR 8'd3
`define OMR_CQS_REM_ACCESS_ERR 8'd4
`define OMR_CQS_REM_OP_ERR 8'd5
`define OMR_CQS_RETRY_EXC_ERR 8'd6
`define OMR_CQS_RNR_RETRY_EXC_ERR 8'd7
`define OMR_CQS_LOC_DMA_ERR 8'd8
`define OMR_CQS_REM_INV_REQ_ERR 8'd9

// ---------------------------------------------------------------------------------------------
// QP context: 128 bytes = 16 64-bit words, little-endian, at CTX_BASE + QPN * 128.
// Every word has one writing unit (Data structures, QP context), so masked word writes through the
// context cache never lose another unit's update. Bit offsets within the 1024-bit line.
// ---------------------------------------------------------------------------------------------
`define OMR_CTX_BYTES 128
`define OMR_CTX_W 1024
`define OMR_CTX_WORDS 16
// Word 0: state and transport configuration (firmware; the error state is also written by
// hardware, see Data structures, QP context)
`define OMR_CTX_STATE_LSB 0            // [2:0]
`define OMR_CTX_CLASS_LSB 8            // [9:8]   service class
`define OMR_CTX_RETX_MODE_LSB 10       // [10]    0 Go-Back-N, 1 selective repeat
`define OMR_CTX_VLAN_EN_LSB 11         // [11]
`define OMR_CTX_MTU_LSB 12             // [14:12]
`define OMR_CTX_VLAN_TCI_LSB 16        // [31:16]
`define OMR_CTX_BURST_LSB 32           // [39:32] packets per scheduler turn (0 = 256)
`define OMR_CTX_RETRY_LIMIT_LSB 40     // [42:40]
`define OMR_CTX_RNR_LIMIT_LSB 44       // [46:44] (7 = retry forever)
`define OMR_CTX_TIMEOUT_LSB 48         // [52:48] retransmit timeout code
`define OMR_CTX_MIN_RNR_LSB 56         // [60:56] RNR timer code sent in RNR NAKs
// Word 1: peer address (firmware)
`define OMR_CTX_DMAC_LSB 64            // [111:64]
`define OMR_CTX_SPORT_LSB 112          // [127:112] UDP source port (0 = base | QPN)
// Word 2: peer address (firmware)
`define OMR_CTX_DIP_LSB 128            // [159:128]
`define OMR_CTX_RQPN_LSB 160           // [183:160] remote QPN
`define OMR_CTX_DSCP_LSB 184           // [189:184]
// Word 3: send queue (firmware)
`define OMR_CTX_SQ_BASE_LSB 192        // [239:192] 64-byte aligned
`define OMR_CTX_SQ_LOG_LSB 240         // [243:240] log2 of SQ size in segments (4..15)
`define OMR_CTX_RQ_LOG_LSB 244         // [247:244] log2 of RQ size in segments
`define OMR_CTX_PD_LSB 248             // [255:248] protection domain (low byte)
// Word 4: receive queue and send CQ (firmware)
`define OMR_CTX_RQ_BASE_LSB 256        // [303:256]
`define OMR_CTX_SCQ_LSB 304            // [319:304] send CQ number
// Word 5: receive CQ, rate limiter configuration (firmware)
`define OMR_CTX_RCQ_LSB 320            // [335:320] receive CQ number
`define OMR_CTX_PD_HI_LSB 336          // [343:336] protection domain (high byte)
`define OMR_CTX_RATE_LSB 352           // [367:352] bytes added per rate tick (0 = unlimited)
`define OMR_CTX_BUCKET_LSB 368         // [383:368] bucket size in 64-byte units
// Word 6: requester position (segmenter)
`define OMR_CTX_NPSN_LSB 384           // [407:384] next PSN to send
`define OMR_CTX_SQ_NEXT_LSB 408        // [423:408] SQ segment index of the WQE being segmented
`define OMR_CTX_SSN_LSB 424            // [447:424] send message sequence number
// Word 7: requester message position (segmenter)
`define OMR_CTX_MSG_OFF_LSB 448        // [479:448] bytes of the current WQE already segmented
`define OMR_CTX_SGE_IDX_LSB 480        // [484:480] SGE index at the message position
`define OMR_CTX_SGE_OFF_LSB 488        // [511:488] byte offset within that SGE (24 bits)
// Word 8: rate limiter state (segmenter)
`define OMR_CTX_TOKENS_LSB 512         // [543:512] tokens in bytes (signed)
`define OMR_CTX_TOKEN_TIME_LSB 544     // [559:544] rate tick of the last refill
// Word 9: acknowledgement position (requester ACK handling)
`define OMR_CTX_UNA_PSN_LSB 576        // [599:576] oldest unacknowledged PSN
`define OMR_CTX_UNA_WQE_PSN_LSB 600    // [623:600] first PSN of the WQE at sq_done
`define OMR_CTX_SQ_DONE_LSB 624        // [639:624] SQ segment index of the oldest unreleased WQE
// Word 10: responder position (responder)
`define OMR_CTX_EPSN_LSB 640           // [663:640] expected PSN
`define OMR_CTX_RMSN_LSB 664           // [687:664] responder MSN
`define OMR_CTX_RQ_CI_LSB 688          // [703:688] RQ segment index of the next receive WQE
// Word 11: queue producer indices (register file, on RQ and SQ doorbells)
`define OMR_CTX_RQ_PI_LSB 704          // [719:704]
`define OMR_CTX_SQ_PI_LSB 720          // [735:720] (register file: SQ doorbells)
// Word 12: responder ACK and episode state (responder)
`define OMR_CTX_ACK_PEND_LSB 768       // [775:768] packets received since the last ACK
`define OMR_CTX_NAK_SENT_LSB 776       // [776] a sequence-error NAK was sent this episode
`define OMR_CTX_MSG_STATE_LSB 777      // [778:777] open message, OMR_MSG_* below
`define OMR_CTX_REFUSED_LSB 779        // [779] a request was refused; cleared by an accept at epsn
`define OMR_CTX_RWQE_VALID_LSB 780     // [780] a receive-WQE slot is bound to the open Send
`define OMR_CTX_RWQE_SLOT_LSB 781      // [784:781] that slot of the responder's receive-WQE pool
`define OMR_CTX_RSP_ERR_LSB 785        // [785] a scatter write failed: the responder drops packets
`define OMR_RWQE_SLOT_W 4              // receive-WQE slot index (pool of at most 16)
`define OMR_CTX_RECV_OFF_LSB 800       // [831:800] payload bytes of the open message, in order
// Open-message states of word 12 (Transport document, refused requests)
`define OMR_MSG_STATE_W 2
`define OMR_MSG_NONE 2'd0
`define OMR_MSG_WRITE 2'd1
`define OMR_MSG_SEND 2'd2
`define OMR_MSG_RESYNC 2'd3      // selective repeat moved epsn past unseen opcodes
// Word 13: selective-repeat bitmap low half; word 14 high half (responder)
`define OMR_CTX_SR_BITMAP_LSB 832      // [959:832] bit i: PSN epsn+1+i received
`define OMR_SR_BITMAP_W 128
// Word 15: release count, retry state and per-QP counts (requester ACK handling)
`define OMR_CTX_MSN_DONE_LSB 960       // [983:960] WQEs released (ssn of the WQE at sq_done)
`define OMR_CTX_RETRY_CNT_LSB 984      // [986:984]
`define OMR_CTX_RNR_CNT_LSB 987        // [989:987]
`define OMR_CTX_REPLAY_SEQ_LSB 990     // [991:990] stepped on every replay decision
`define OMR_CTX_RETX_COUNT_LSB 992     // [1003:992] replay decisions (saturating)
`define OMR_CTX_NAK_COUNT_LSB 1004     // [1015:1004] NAKs and RNR NAKs received (saturating)
`define OMR_CTX_COUNT_W 12             // width of retx_count and nak_count
`define OMR_CTX_TMR_ST_LSB 1016        // [1017:1016] timer state: 0 idle, 1 running, 2 touched
`define OMR_CTX_TMR_KIND_BIT 1018      // timer kind: 0 timeout, 1 RNR wait
`define OMR_CTX_TMR_GRP_LSB 1019       // [1020:1019] round group (tick position bits k+1:k)
`define OMR_CTX_TMR_RNR_LSB 1021       // [1023:1021] RNR wait exponent - 2 (RNR code bits 4:2)
`define OMR_REPLAY_SEQ_W 2
// Word indices (for write masks)
`define OMR_CTXW_CFG 0
`define OMR_CTXW_PEER_MAC 1
`define OMR_CTXW_PEER_IP 2
`define OMR_CTXW_SQ 3
`define OMR_CTXW_RQ 4
`define OMR_CTXW_RATE_CFG 5
`define OMR_CTXW_REQ_POS 6
`define OMR_CTXW_REQ_MSG 7
`define OMR_CTXW_RATE_STATE 8
`define OMR_CTXW_ACK 9
`define OMR_CTXW_RESP_POS 10
`define OMR_CTXW_RQ_PI 11
`define OMR_CTXW_RESP_ACK 12
`define OMR_CTXW_SR_LO 13
`define OMR_CTXW_SR_HI 14
`define OMR_CTXW_COUNTS 15

// ---------------------------------------------------------------------------------------------
// Key table entry (32 bytes, little-endian) and page table entry (8 bytes)
// ---------------------------------------------------------------------------------------------
`define OMR_KEY_ENTRY_BYTES 32
`define OMR_KEYE_VALID_LSB 0           // [0]
`define OMR_KEYE_ACC_LSB 1             // [4:1] access rights, bits below
`define OMR_KEYE_PAGED_LSB 5           // [5] 1 = translate through the page table
`define OMR_KEYE_TAG_LSB 8             // [15:8] key variant, must equal key[7:0]
`define OMR_KEYE_PD_LSB 16             // [31:16] protection domain
`define OMR_KEYE_VA_LSB 64             // [127:64] start address of the region
`define OMR_KEYE_LEN_LSB 128           // [191:128] length of the region in bytes
`define OMR_KEYE_PT_LSB 192            // [239:192] page table base (8-byte entries)
`define OMR_ACC_LOCAL_WRITE 0
`define OMR_ACC_REMOTE_READ 1
`define OMR_ACC_REMOTE_WRITE 2
`define OMR_ACC_LOCAL_READ 3
`define OMR_PTE_BYTES 8                // [0] valid, [47:12] physical page number * 4096
`define OMR_PAGE_SHIFT 12
`define OMR_KEYE_BASE_LSB 192          // [239:192] paged: page table base; unpaged: DRAM base
`define OMR_KEYE_START_LSB 64          // [127:64] same field as OMR_KEYE_VA_LSB
`define OMR_PTE_VALID_LSB 0            // [0]
`define OMR_PTE_PAGE_LSB 12            // [47:12] DRAM page address bits 47:12
`define OMR_PAGE_BYTES 4096
// Key and translation unit: access kinds (s_req_acc, the rights bit 1 + acc) use OMR_ACC_*;
// response codes (Key and translation unit document, "Lookup")
`define OMR_KEY_CODE_W 4
`define OMR_KEY_OK 4'd0
`define OMR_KEY_RANGE 4'd1        // key index beyond the table
`define OMR_KEY_INVALID 4'd2      // entry not valid
`define OMR_KEY_TAG 4'd3          // key variant differs from the entry's tag
`define OMR_KEY_PD 4'd4           // protection domain mismatch
`define OMR_KEY_RIGHTS 4'd5       // access right missing
`define OMR_KEY_BOUNDS 4'd6       // access not inside the region
`define OMR_KEY_PAGE 4'd7         // page table entry not valid
`define OMR_KEY_KEY_ERR 4'd8      // key table read: SLVERR or DECERR
`define OMR_KEY_PTE_ERR 4'd9      // page table read: SLVERR or DECERR
`define OMR_KEY_INV_ONE 2'd0      // s_inv_op: one key
`define OMR_KEY_INV_KEYS 2'd1     // every key
`define OMR_KEY_INV_PAGES 2'd2    // every page
`define OMR_KEY_INV_ALL 2'd3      // keys and pages

// ---------------------------------------------------------------------------------------------
// DMA engine clients. Read clients and write clients are separate port vectors.
// ---------------------------------------------------------------------------------------------
`define OMR_DMA_NUM_RD 6
`define OMR_DMA_RD_DESC 0      // descriptor cache refills
`define OMR_DMA_RD_CTX 1       // context cache fills
`define OMR_DMA_RD_GATHER 2    // TX payload gather (requests)
`define OMR_DMA_RD_ACK 3       // requester ACK handling: send WQE re-read
`define OMR_DMA_RD_RWQE 4      // responder: receive WQE fetch
`define OMR_DMA_RD_RDRSP 5     // TX payload gather (read responses)
// Engine defaults for n read clients (client c at [5c +: 5] and [4c +: 4]): reorder shares in
// sixteenths (six clients: 2 each and the request gather 6, 256 bytes each in a 2 KB buffer;
// three: descriptor 4, context 2, gather 10) and arbitration weights (the gathers 2, the others
// 1); omr_top sets its own shares per configuration
`define OMR_DMA_RD_SHARE_DFLT(n) \
    (((n) == 6) ? {5'd2, 5'd2, 5'd2, 5'd6, 5'd2, 5'd2} : {5'd10, 5'd2, 5'd4})
`define OMR_DMA_RD_WEIGHTS_DFLT(n) (((n) == 6) ? 24'h211211 : 12'h211)
// Read clients whose requests start 64-byte aligned (the send and receive queues and the
// contexts are 64- and 128-byte aligned): descriptor, context, ACK WQE re-read, receive WQE
`define OMR_DMA_RD_ALIGNED 6'b011011
`define OMR_DMA_NUM_WR 4
`define OMR_DMA_WR_CTX 0       // context cache write-backs
`define OMR_DMA_WR_SCATTER 1   // RX payload placement
`define OMR_DMA_WR_CMPL 2      // CQE writes
`define OMR_DMA_WR_RDPLACE 3   // RDMA Read response placement (requester)
`define OMR_AXI_RESP_OKAY 2'b00
`define OMR_AXI_RESP_EXOKAY 2'b01
`define OMR_AXI_RESP_SLVERR 2'b10
`define OMR_AXI_RESP_DECERR 2'b11
`define OMR_AXI_BURST_INCR 2'b01
`define OMR_AXI_MAX_BURST_BYTES 1024
`define OMR_AXI_BOUNDARY_BYTES 4096

// ---------------------------------------------------------------------------------------------
// Context cache clients
// ---------------------------------------------------------------------------------------------
`define OMR_CTX_NUM_CLIENTS 6
`define OMR_CTXC_SEGMENTER 0
`define OMR_CTXC_ACK 1         // requester ACK handling
`define OMR_CTXC_RESPONDER 2
`define OMR_CTXC_CMPL 3        // completion unit (CQ numbers, error state)
`define OMR_CTXC_REGS 4        // register file: QP setup, RQ doorbells, debug window
`define OMR_CTXC_SCHED 5       // doorbell scheduler: class lookups (reads of word 0)

// Context cache write operations (request field op): applied to each 64-bit word in the mask at
// the cache's data stage, in the QP's request order
`define OMR_CTX_OP_W 2
`define OMR_CTX_OP_WRITE 2'd0  // replace the word with wdata
`define OMR_CTX_OP_SET 2'd1    // word | wdata
`define OMR_CTX_OP_CLEAR 2'd2  // word & ~wdata
`define OMR_CTX_OP_FIELD 2'd3  // bits 31:0 := wdata[31:0] under the bit mask wdata[63:32]
// Words that take operations 1 to 3 (each costs a 64-bit operation select in the data stage);
// other words always take operation 0: 0 (state: firmware and the QP error path), 11 (rq_pi and
// sq_pi: RQ and SQ doorbells)
`define OMR_CTX_OP_WORDS 16'h0801

// ---------------------------------------------------------------------------------------------
// QP error path (completion unit): report sources, asynchronous event queue entry in DRAM
// ---------------------------------------------------------------------------------------------
`define OMR_QPERR_NUM_SRC 5
`define OMR_QPERR_CTX 0        // context cache: failed fill, write-back failed every retry
`define OMR_QPERR_SEG 1        // segmenter: descriptor refill error, WQE errors
`define OMR_QPERR_TXB 2        // TX frame builder: gather SLVERR/DECERR of a frame
`define OMR_QPERR_RESP 3       // responder: scatter write error on its own QP
`define OMR_QPERR_ACK 4        // requester ACK handling: retry and RNR exhaustion, remote NAKs
`define OMR_AEQE_EVENT_LSB 0   // [31:0] {code[7:0], id[23:0]}; QP error: id = {cause, qpn[15:0]}
`define OMR_AEQE_OWNER_LSB 248 // [248] owner (phase) bit, flips on each pass of the ring
`define OMR_AEQ_QP_ERR 8'd4    // event code: QP moved to the error state (id = QPN)
`define OMR_AEQ_QP_CTX_LOST 8'd5 // event code: as 4, the QP context cannot be read: no CQE follows

// ---------------------------------------------------------------------------------------------
// RX drop reasons (4 bits; one event counter each)
// ---------------------------------------------------------------------------------------------
`define OMR_DROP_NONE 4'd0
`define OMR_DROP_MAC_ERR 4'd1      // tuser error flag on the frame
`define OMR_DROP_ETHERTYPE 4'd2    // not IPv4 (after an optional 802.1Q tag)
`define OMR_DROP_IP_HDR 4'd3       // IPv4 version, header length, fragment, protocol
`define OMR_DROP_IP_CSUM 4'd4
`define OMR_DROP_LENGTH 4'd5       // IPv4/UDP lengths disagree with the frame, runt frame
`define OMR_DROP_UDP_PORT 4'd6
`define OMR_DROP_UDP_CSUM 4'd7
`define OMR_DROP_CRC 4'd8          // CRC-32 trailer
`define OMR_DROP_OPCODE 4'd9
`define OMR_DROP_QPN 4'd10         // QPN out of range
`define OMR_DROP_QP_STATE 4'd11    // QP not in the ready-to-send state
`define OMR_DROP_BUF_FULL 4'd12    // store-and-forward buffer or descriptor queue full
`define OMR_DROP_TOO_LONG 4'd13    // frame longer than the largest MTU frame
`define OMR_DROP_DISABLED 4'd14    // frame received while CTRL.enable is 0
`define OMR_DROP_REFUSED 4'd15     // request refused by the responder (NAK 0x61 or 0x62)

// ---------------------------------------------------------------------------------------------
// Turn done reasons (segmenter to scheduler); the scheduler's rule for each is in the
// Architecture document, streams between units
// ---------------------------------------------------------------------------------------------
`define OMR_TURN_REASON_W 3
`define OMR_TURN_BURST 3'd0        // burst used up: re-queue at the tail if work remains
`define OMR_TURN_DRAINED 3'd1      // sq_next reached the handed producer index
`define OMR_TURN_TOKENS 3'd2       // no rate-limiter tokens: re-queue at the tail
`define OMR_TURN_RETRY 3'd3        // descriptor cache could not take the request: re-queue
`define OMR_TURN_WINDOW 3'd4       // send window or outstanding-segment limit: park until a wake
`define OMR_TURN_STOPPED 3'd5      // QP not ready-to-send or WQE invalid: idle until a doorbell

// ---------------------------------------------------------------------------------------------
// Counter event indices: each unit drives an 8- or 16-bit slice of the event vector, one
// single-cycle pulse per event. 64 counters select from these (Registers).
// ---------------------------------------------------------------------------------------------
`define OMR_NUM_EVENTS 128
`define OMR_EVT_SCHED_LSB 0        // 8: doorbell scheduler
`define OMR_EVT_DESC_LSB 8         // 8: descriptor cache
`define OMR_EVT_SEG_LSB 16         // 8: WQE parser and segmenter
`define OMR_EVT_CTX_LSB 24         // 8: context cache
`define OMR_EVT_DMA_LSB 32         // 8: DMA engine
`define OMR_EVT_TXB_LSB 40         // 8: TX frame builder
`define OMR_EVT_RXP_LSB 48         // 16: RX parser (index 48 + drop reason for drops)
`define OMR_EVT_RESP_LSB 64        // 8: responder
`define OMR_EVT_ACK_LSB 72         // 8: requester ACK handling
`define OMR_EVT_CMPL_LSB 80        // 8: completion unit
`define OMR_EVT_REGS_LSB 88        // 8: register file
`define OMR_EVT_RXP_EXT_LSB 96     // 4: RX parser, second slice (DISABLED, REFUSED drops)
`define OMR_EVT_RESP_EXT_LSB 100   // 4: responder, second slice (refusals by NAK, earlier life)
`define OMR_EVT_RDRSP_LSB 108      // 4: RDMA Read responder (read-request table)
`define OMR_EVT_RDRSP_W 4
`define OMR_EVT_EXT_W 4
`define OMR_EVT_RETX_LSB 104       // 4: retransmit timer wheel
`define OMR_EVT_RDQ_LSB 112        // 8: Read response placement
`define OMR_EVT_KEY_LSB 120        // 8: key and translation unit (not yet wired)

// Requester replay fields of the segmenter (word 8); the ACK handling's (words 9 and 15) are
// in the context block above
`define OMR_CTX_REPLAY_SEEN_LSB 560    // [561:560] word 8 [49:48]: segmenter's copy of replay_seq
`define OMR_CTX_ACKCNT_LSB 568         // [575:568] word 8 [63:56]: packets since the last ack request
`define OMR_CTX_RD_FENCE_BIT 562       // word 8 [50]: a Read was sent last and is not released
`define OMR_EVT_UNIT_W 8

// ---------------------------------------------------------------------------------------------
// Requester ACK handling, timer wheel and QP error streams
// ---------------------------------------------------------------------------------------------
`define OMR_TMR_CODE_W 5        // timeout code, RNR code, and the exponent k of a tmr_cmd link
`define OMR_TMR_NOW_W 32        // tmr_now: the timer wheel's tick position

`endif
