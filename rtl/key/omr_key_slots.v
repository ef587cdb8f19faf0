// omr_key_slots: request slots of the key and translation unit. A lookup takes the lowest free
// slot when accepted (alloc) and gives it back when its response leaves the response FIFO
// (free); its request fields are written once into the record RAM at the slot. A lookup that
// misses parks in its slot: waiting on a walk slot (ready when that walk has landed) or waiting
// for any free walk slot (ready while one is free). Replay: R0 picks the lowest ready slot and
// reads its record; R1 presents it (r1_*) to the pipeline's stage A, which takes it ahead of new
// requests; the slot leaves the parked state at the pick.
// park_ref[w] is high while a parked slot or the replay in R1 refers to walk slot w.
// Latency: ready to r1_valid 1 cycle. Handshakes: none (alloc, free and park are pulses that
// the caller issues only when legal; r1 is taken unconditionally by stage A).
`default_nettype none

`include "omr_defs.vh"
`include "omr_key_defs.vh"

module omr_key_slots #(
    parameter REQ_SLOTS = 16,
    parameter WALKS     = 4
) (
    // Clock and reset
    input  wire                         clk,
    input  wire                         rst,
    // Allocation at acceptance, with the request record
    output wire                         slot_avail,
    output wire                         slot_avail_next,
    output wire [$clog2(REQ_SLOTS)-1:0] alloc_slot,
    input  wire                         alloc_en,
    input  wire [      `OMR_KREC_W-1:0] alloc_rec,
    // Release when the response leaves
    input  wire                         free_en,
    input  wire [$clog2(REQ_SLOTS)-1:0] free_slot,
    // Park from the key stage (C) and from the page stage (E)
    input  wire                         park_c_en,
    input  wire [$clog2(REQ_SLOTS)-1:0] park_c_slot,
    input  wire                         park_c_walk_en,
    input  wire [    $clog2(WALKS)-1:0] park_c_walk,
    input  wire                         park_e_en,
    input  wire [$clog2(REQ_SLOTS)-1:0] park_e_slot,
    input  wire                         park_e_walk_en,
    input  wire [    $clog2(WALKS)-1:0] park_e_walk,
    // Walk state
    input  wire [            WALKS-1:0] walk_landed,
    input  wire                         walk_free_any,
    output wire [            WALKS-1:0] park_ref,
    output wire                         parked_any,
    output wire                         pick_now,
    // Replay to stage A
    output wire                         r1_valid,
    output wire [$clog2(REQ_SLOTS)-1:0] r1_slot,
    output wire [     `OMR_KMODE_W-1:0] r1_mode,
    output wire [    $clog2(WALKS)-1:0] r1_walk,
    output wire [      `OMR_KREC_W-1:0] r1_rec
);

    localparam SLOT_W = $clog2(REQ_SLOTS);
    localparam WID_W = $clog2(WALKS);

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (REQ_SLOTS < 8 || REQ_SLOTS > 64 || (1 << SLOT_W) != REQ_SLOTS) begin : g_bad_slots
            omr_param_error_key_slots_req_slots u_error ();
        end
        if (WALKS < 2 || (1 << WID_W) != WALKS) begin : g_bad_walks
            omr_param_error_key_slots_walks u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Free slots
    // ---------------------------------------------------------------------------------------------
    reg  [REQ_SLOTS-1:0] free_reg;
    reg  [REQ_SLOTS-1:0] free_next;
    wire [REQ_SLOTS-1:0] free_onehot;
    wire                 free_any;

    omr_prio_enc #(
        .N(REQ_SLOTS)
    ) u_alloc (
        .in        (free_reg),
        .out_valid (free_any),
        .out_idx   (alloc_slot),
        .out_onehot(free_onehot)
    );

    always @* begin
        free_next = free_reg;
        if (alloc_en) begin
            free_next = free_next & ~free_onehot;
        end
        if (free_en) begin
            free_next[free_slot] = 1'b1;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            free_reg <= {REQ_SLOTS{1'b1}};
        end else begin
            free_reg <= free_next;
        end
    end

    assign slot_avail      = free_any;
    assign slot_avail_next = |free_next;

    // ---------------------------------------------------------------------------------------------
    // Park state and replay pick (R0)
    // ---------------------------------------------------------------------------------------------
    reg     [      REQ_SLOTS-1:0] park_reg;
    reg     [      REQ_SLOTS-1:0] wwalk_reg;
    reg     [      REQ_SLOTS-1:0] page_reg;
    reg     [REQ_SLOTS*WID_W-1:0] walk_reg;
    reg     [      REQ_SLOTS-1:0] ready;
    reg     [          WALKS-1:0] ref_park;
    wire                          pick_valid;
    wire    [         SLOT_W-1:0] pick_slot;
    wire    [      REQ_SLOTS-1:0] pick_onehot;
    integer                       s;
    integer                       v;
    always @* begin
        for (s = 0; s < REQ_SLOTS; s = s + 1) begin
            if (wwalk_reg[s]) begin
                ready[s] = park_reg[s] && walk_landed[walk_reg[s*WID_W+:WID_W]];
            end else begin
                ready[s] = park_reg[s] && walk_free_any;
            end
        end
    end

    always @* begin
        ref_park = {WALKS{1'b0}};
        for (s = 0; s < REQ_SLOTS; s = s + 1) begin
            for (v = 0; v < WALKS; v = v + 1) begin
                if (park_reg[s] && wwalk_reg[s] && walk_reg[s*WID_W+:WID_W] == v[WID_W-1:0]) begin
                    ref_park[v] = 1'b1;
                end
            end
        end
    end

    omr_prio_enc #(
        .N(REQ_SLOTS)
    ) u_pick (
        .in        (ready),
        .out_valid (pick_valid),
        .out_idx   (pick_slot),
        .out_onehot(pick_onehot)
    );

    always @(posedge clk) begin
        if (rst) begin
            park_reg <= {REQ_SLOTS{1'b0}};
        end else begin
            park_reg <= park_reg & ~(pick_valid ? pick_onehot : {REQ_SLOTS{1'b0}});
            if (park_c_en) begin
                park_reg[park_c_slot] <= 1'b1;
            end
            if (park_e_en) begin
                park_reg[park_e_slot] <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (park_c_en) begin
            wwalk_reg[park_c_slot]             <= park_c_walk_en;
            page_reg[park_c_slot]              <= 1'b0;
            walk_reg[park_c_slot*WID_W+:WID_W] <= park_c_walk;
        end
        if (park_e_en) begin
            wwalk_reg[park_e_slot]             <= park_e_walk_en;
            page_reg[park_e_slot]              <= 1'b1;
            walk_reg[park_e_slot*WID_W+:WID_W] <= park_e_walk;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // R1: the picked slot's record and mode
    // ---------------------------------------------------------------------------------------------
    reg                     r1_valid_reg;
    reg  [      SLOT_W-1:0] r1_slot_reg;
    reg  [`OMR_KMODE_W-1:0] r1_mode_reg;
    reg  [       WID_W-1:0] r1_walk_reg;
    wire                    pick_wwalk = wwalk_reg[pick_slot];
    wire                    pick_page = page_reg[pick_slot];

    always @(posedge clk) begin
        if (rst) begin
            r1_valid_reg <= 1'b0;
        end else begin
            r1_valid_reg <= pick_valid;
        end
    end

    always @(posedge clk) begin
        if (pick_valid) begin
            r1_slot_reg <= pick_slot;
            r1_walk_reg <= walk_reg[pick_slot*WID_W+:WID_W];
            if (!pick_wwalk) begin
                r1_mode_reg <= `OMR_KMODE_NORMAL;
            end else if (pick_page) begin
                r1_mode_reg <= `OMR_KMODE_PAGE_BYP;
            end else begin
                r1_mode_reg <= `OMR_KMODE_KEY_BYP;
            end
        end
    end

    // Record RAM: REQ_SLOTS x 154 bits, a macro under the RAM policy of about 1 Kbit
    omr_ram_1r1w #(
        .WIDTH         (`OMR_KREC_W),
        .DEPTH         (REQ_SLOTS),
        .MACRO_MIN_BITS(1024)
    ) u_rec (
        .clk    (clk),
        .wr_en  (alloc_en),
        .wr_addr(alloc_slot),
        .wr_data(alloc_rec),
        .rd_en  (pick_valid),
        .rd_addr(pick_slot),
        .rd_data(r1_rec)
    );

    // The replay in R1 still refers to its walk slot (its cache read is at stage B or E)
    reg [WALKS-1:0] ref_r1;
    always @* begin
        ref_r1 = {WALKS{1'b0}};
        if (r1_valid_reg && r1_mode_reg != `OMR_KMODE_NORMAL) begin
            ref_r1[r1_walk_reg] = 1'b1;
        end
    end

    assign park_ref   = ref_park | ref_r1;
    assign parked_any = |park_reg;
    assign pick_now   = pick_valid;
    assign r1_valid   = r1_valid_reg;
    assign r1_slot    = r1_slot_reg;
    assign r1_mode    = r1_mode_reg;
    assign r1_walk    = r1_walk_reg;

endmodule

`default_nettype wire
