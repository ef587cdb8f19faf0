// omr_trace_src: input register of one trace source (Trace buffer, Filter, Trigger and "Write
// port and lost records"). In the source's handshake cycle (ev_valid) the event is filtered by
// source enable, QPN and (if HAS_OPC) opcode, compared with the trigger, and loaded with the
// timestamp of that cycle if the register is empty or written out in this cycle; otherwise a
// passing event is lost (lost, a combinational pulse of that cycle).
// Latency: handshake to rec_valid 1 cycle. rec_taken (the write port took this record) and flush
// (capture ends or restarts: the register and this cycle's event are discarded) act at the edge.
// No backpressure: ev_valid is an observed handshake, never refused.
`default_nettype none

module omr_trace_src #(
    parameter       SRC_ID  = 0,
    parameter [0:0] HAS_OPC = 1'b1
) (
    // Clock and reset
    input  wire         clk,
    input  wire         rst,
    // Capture control
    input  wire         cap,
    input  wire         flush,
    input  wire [ 31:0] timestamp,
    // Filter configuration
    input  wire         cfg_src_en,
    input  wire [ 23:0] cfg_qpn_match,
    input  wire [ 23:0] cfg_qpn_mask,
    input  wire [  7:0] cfg_opc_match,
    input  wire [  7:0] cfg_opc_mask,
    // Trigger configuration
    input  wire         cfg_trig_en,
    input  wire [ 23:0] cfg_trig_qpn_match,
    input  wire [ 23:0] cfg_trig_qpn_mask,
    input  wire [  7:0] cfg_trig_opc_match,
    input  wire [  7:0] cfg_trig_opc_mask,
    // Observed event
    input  wire         ev_valid,
    input  wire [ 23:0] ev_qpn,
    input  wire [  7:0] ev_opcode,
    input  wire [ 23:0] ev_psn,
    input  wire [ 31:0] ev_info,
    // Record to the write port
    output wire         rec_valid,
    output wire [127:0] rec_data,
    output wire         rec_trig,
    input  wire         rec_taken,
    output wire         lost
);

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((SRC_ID < 0) || (SRC_ID > 15)) begin : g_bad_src
            omr_param_error_trace_src_id u_error ();
        end
    endgenerate

    localparam [3:0] SRC_FIELD = SRC_ID;

    // ---------------------------------------------------------------------------------------------
    // Filter and trigger match of the event (Trace buffer, Filter and Trigger)
    // ---------------------------------------------------------------------------------------------
    wire qpn_pass = (((ev_qpn ^ cfg_qpn_match) & cfg_qpn_mask) == 24'd0);
    wire opc_pass = !HAS_OPC || (((ev_opcode ^ cfg_opc_match) & cfg_opc_mask) == 8'd0);
    wire trig_qpn = (((ev_qpn ^ cfg_trig_qpn_match) & cfg_trig_qpn_mask) == 24'd0);
    wire trig_opc = !HAS_OPC || (((ev_opcode ^ cfg_trig_opc_match) & cfg_trig_opc_mask) == 8'd0);
    wire ev_pass = cap && ev_valid && cfg_src_en && qpn_pass && opc_pass;
    wire ev_trig = cfg_trig_en && trig_qpn && trig_opc;

    // ---------------------------------------------------------------------------------------------
    // Load or lose
    // ---------------------------------------------------------------------------------------------
    reg valid_reg;
    reg valid_next;
    reg trig_reg;
    reg [119:0] data_reg;
    wire room = !valid_reg || rec_taken;
    wire load = ev_pass && room && !flush;

    always @* begin
        valid_next = valid_reg;
        if (flush) begin
            valid_next = 1'b0;
        end else if (load) begin
            valid_next = 1'b1;
        end else if (rec_taken) begin
            valid_next = 1'b0;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            valid_reg <= 1'b0;
        end else begin
            valid_reg <= valid_next;
        end
    end

    // Stored fields: {info, opcode, psn, qpn, timestamp}; the source number is a constant
    always @(posedge clk) begin
        if (load) begin
            data_reg <= {ev_info, ev_opcode, ev_psn, ev_qpn, timestamp};
        end
    end

    always @(posedge clk) begin
        if (load) begin
            trig_reg <= ev_trig;
        end
    end

    assign rec_valid = valid_reg;
    assign rec_trig  = trig_reg;
    assign rec_data  = {data_reg[119:56], 4'd0, SRC_FIELD, data_reg[55:0]};
    assign lost      = ev_pass && !room;

endmodule

`default_nettype wire
