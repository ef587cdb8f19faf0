// tb_tmr_if: the ports of the requester timer wheel for its unit test: the arm stream from the
// segmenter (tmr_arm), the link command stream from the ACK handling (tmr_cmd), the timer-check
// stream to the ACK handling (tmr_fire), the QP notice (qpcfg, idle unless a test drives it),
// the tick position (now), the tick setting, init_done and the counter events. QPNs are 16 bits here; the top module connects the low QPN_W bits.
// Testbench classes sample at the rising edge and drive with nonblocking assignments after it.
interface tb_tmr_if (
    input logic clk,
    input logic rst
);
    // tmr_arm: segmenter to timer
    logic        arm_valid;
    logic        arm_ready;
    logic [15:0] arm_qpn;
    logic [ 4:0] arm_code;
    // tmr_cmd: ACK handling to timer (link for 2^k ticks)
    logic        cmd_valid;
    logic        cmd_ready;
    logic [15:0] cmd_qpn;
    logic [ 4:0] cmd_k;
    // tmr_fire: timer check to the ACK handling
    logic        fire_valid;
    logic        fire_ready;
    logic [15:0] fire_qpn;
    // qpcfg: QP notice to the timer (state: OMR_QPS_*); idle from time 0
    logic        qpcfg_valid = 1'b0;
    logic        qpcfg_ready;
    logic [15:0] qpcfg_qpn = 16'd0;
    logic [ 2:0] qpcfg_state = 3'd0;
    // Tick position, configuration, initialization, events
    logic [31:0] now;
    logic [15:0] cfg_tick;
    logic        init_done;
    logic [ 7:0] evt;
endinterface
