// Internal encodings of the key and translation unit (rtl/key): pipeline modes, the cached key
// entry and the request record. Formats in DRAM are in omr_defs.vh.
`ifndef OMR_KEY_DEFS_VH
`define OMR_KEY_DEFS_VH

// Pipeline mode of a lookup pass
`define OMR_KMODE_W 2
`define OMR_KMODE_NORMAL 2'd0      // look both caches up
`define OMR_KMODE_KEY_BYP 2'd1     // replay after a key walk: key entry from the walk slot
`define OMR_KMODE_PAGE_BYP 2'd2    // replay after a page walk: key checks passed before, page
                                   // table entry from the walk slot
`define OMR_KMODE_INV 2'd3         // invalidation of one key cache entry

// Cached key entry: fields derived from the key table entry when it lands
`define OMR_KENT_XBASE_LSB 0       // [47:0] paged: page table base - 8 * (start / 4096);
                                   // unpaged: base - start (both modulo 2^48)
`define OMR_KENT_END_LSB 48        // [112:48] start + length, 65 bits
`define OMR_KENT_START_LSB 113     // [176:113]
`define OMR_KENT_PD_LSB 177        // [192:177]
`define OMR_KENT_VTAG_LSB 193      // [200:193] key variant
`define OMR_KENT_PAGED 201
`define OMR_KENT_RIGHTS_LSB 202    // [205:202] bit acc: access kind acc granted
`define OMR_KENT_W 206
`define OMR_KEND_W 65
// Cached page table entry: DRAM page address bits 47:12
`define OMR_KPAGE_W 36

// Request record (record RAM, one per request slot)
`define OMR_KREC_TAG_LSB 0         // [7:0]
`define OMR_KREC_LEN_LSB 8         // [39:8]
`define OMR_KREC_VA_LSB 40         // [103:40]
`define OMR_KREC_ACC_LSB 104       // [105:104]
`define OMR_KREC_PD_LSB 106        // [121:106]
`define OMR_KREC_KEY_LSB 122       // [153:122]
`define OMR_KREC_W 154

// Walk identity: key index (24 bits, zero-extended) or page table entry address bits 47:3
`define OMR_KIDENT_W 45
`define OMR_KINDEX_W 24

`endif
