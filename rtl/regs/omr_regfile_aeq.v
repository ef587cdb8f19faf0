// omr_regfile_aeq: registers of the asynchronous event queue ring in DRAM (Registers, Map,
// AEQ_BASE_LO to AEQ_PI): ring base and configuration (enable, vector, log2 of the entry
// count), the firmware's consumer index, and the read-only producer index, overflow and write
// error flags, kept by the completion unit.
// A write of AEQ_CFG also pulses cfg_aeq_reset (the completion unit sets its producer index
// to 0), so firmware sets the ring up with AEQ_BASE_*, AEQ_CI = 0, then AEQ_CFG.
// Write: wr_en performs a write of wr_data under the byte mask wr_be at offset wr_addr; outputs
// change the cycle after. Read: rd_en at rd_addr gives rd_data one cycle later (registered; 0
// for offsets not here). The enclosing register file decodes which offsets belong here.
`default_nettype none
`include "omr_defs.vh"

module omr_regfile_aeq (
    // Clock and reset
    input  wire                        clk,
    input  wire                        rst,
    // Register access
    input  wire                        wr_en,
    input  wire [                11:0] wr_addr,
    input  wire [`OMR_AXIL_DATA_W-1:0] wr_data,
    input  wire [`OMR_AXIL_DATA_W-1:0] wr_be,
    input  wire                        rd_en,
    input  wire [                11:0] rd_addr,
    output wire [`OMR_AXIL_DATA_W-1:0] rd_data,
    // Ring status from the completion unit
    input  wire [   `OMR_CQ_IDX_W-1:0] sts_aeq_pi,
    input  wire                        sts_aeq_ovf,
    input  wire                        sts_aeq_wr_err,
    // Ring configuration to the completion unit
    output wire                        cfg_aeq_en,
    output wire [     `OMR_ADDR_W-1:5] cfg_aeq_base,
    output wire [                 3:0] cfg_aeq_log_size,
    output wire [                 2:0] cfg_aeq_vector,
    output wire [   `OMR_CQ_IDX_W-1:0] cfg_aeq_ci,
    output wire                        cfg_aeq_reset
);

    // Register offsets (Registers, Map)
    localparam [11:0] A_AEQ_BASE_LO = 12'h420;
    localparam [11:0] A_AEQ_BASE_HI = 12'h424;
    localparam [11:0] A_AEQ_CFG = 12'h428;
    localparam [11:0] A_AEQ_CI = 12'h42C;
    localparam [11:0] A_AEQ_PI = 12'h430;
    // AEQ_CFG fields
    localparam CFG_EN = 0;
    localparam CFG_VEC = 4;  // [6:4]
    localparam CFG_LOG = 8;  // [11:8]

    wire        we_base_lo = wr_en && (wr_addr == A_AEQ_BASE_LO);
    wire        we_base_hi = wr_en && (wr_addr == A_AEQ_BASE_HI);
    wire        we_cfg = wr_en && (wr_addr == A_AEQ_CFG);
    wire        we_ci = wr_en && (wr_addr == A_AEQ_CI);

    reg  [47:5] base_reg;
    reg  [47:5] base_next;
    reg  [11:0] cfg_reg;
    reg  [11:0] cfg_next;
    reg  [15:0] ci_reg;
    reg  [15:0] ci_next;
    reg         reset_reg;

    always @* begin
        base_next = base_reg;
        cfg_next  = cfg_reg;
        ci_next   = ci_reg;
        if (we_base_lo) begin
            base_next[31:5] = (base_reg[31:5] & ~wr_be[31:5]) | (wr_data[31:5] & wr_be[31:5]);
        end
        if (we_base_hi) begin
            base_next[47:32] = (base_reg[47:32] & ~wr_be[15:0]) | (wr_data[15:0] & wr_be[15:0]);
        end
        if (we_cfg) begin
            cfg_next = (cfg_reg & ~wr_be[11:0]) | (wr_data[11:0] & wr_be[11:0]);
        end
        if (we_ci) begin
            ci_next = (ci_reg & ~wr_be[15:0]) | (wr_data[15:0] & wr_be[15:0]);
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            base_reg  <= 43'd0;
            cfg_reg   <= 12'd0;
            ci_reg    <= 16'd0;
            reset_reg <= 1'b0;
        end else begin
            base_reg  <= base_next;
            cfg_reg   <= cfg_next;
            ci_reg    <= ci_next;
            reset_reg <= we_cfg;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Read data (registered)
    // ---------------------------------------------------------------------------------------------
    reg [31:0] rd_data_reg;
    reg [31:0] rd_data_next;

    always @* begin
        case (rd_addr)
            A_AEQ_BASE_LO: rd_data_next = {base_reg[31:5], 5'd0};
            A_AEQ_BASE_HI: rd_data_next = {16'd0, base_reg[47:32]};
            A_AEQ_CFG: rd_data_next = {20'd0, cfg_reg & 12'hF71};
            A_AEQ_CI: rd_data_next = {16'd0, ci_reg};
            A_AEQ_PI: rd_data_next = {14'd0, sts_aeq_wr_err, sts_aeq_ovf, sts_aeq_pi};
            default: rd_data_next = 32'd0;
        endcase
    end

    always @(posedge clk) begin
        if (rd_en) begin
            rd_data_reg <= rd_data_next;
        end
    end

    assign rd_data          = rd_data_reg;
    assign cfg_aeq_en       = cfg_reg[CFG_EN];
    assign cfg_aeq_base     = base_reg;
    assign cfg_aeq_log_size = cfg_reg[CFG_LOG+:4];
    assign cfg_aeq_vector   = cfg_reg[CFG_VEC+:3];
    assign cfg_aeq_ci       = ci_reg;
    assign cfg_aeq_reset    = reset_reg;

endmodule

`default_nettype wire
