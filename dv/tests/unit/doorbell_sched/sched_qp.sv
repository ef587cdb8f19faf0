// sched_qp: reference record of one QP of the doorbell scheduler unit test, kept by
// sched_model from the port handshakes only: its class, the producer indices of its doorbells
// (value and acceptance cycle), the sq_next of its last turn done, whether it is in a turn, and
// the causes that allow or require its next hand-out under the rules of the scheduler document
// (rules per event) and the architecture document (turn done, wake).
class sched_qp;
    int unsigned qpn;
    bit [1:0] cls;  // class as last written
    bit [1:0] old_cls[$];  // classes it had before writes whose bound has not yet passed
    longint unsigned old_cyc[$];  // cycle of each of those writes
    bit has_db;  // a doorbell was accepted since reset
    bit [15:0] latest;  // producer index of the latest doorbell accepted
    bit [15:0] hist_pi[$];  // doorbells since reset, oldest first
    longint unsigned hist_cyc[$];
    bit [15:0] done_idx;  // sq_next of the last turn done
    bit in_turn;  // handed out, its turn done not yet accepted
    bit [15:0] ho_pi;  // producer index of its current or last hand-out
    longint unsigned ho_cycle;
    longint unsigned last_turn_cycle;
    bit [2:0] last_reason;
    bit may;  // a hand-out has a cause (a queueing rule may have applied)
    bit maybe_parked;  // its last turn ended WINDOW with no wake since the turn before
    bit wake_since_turn;  // a wake was accepted since its last turn done
    bit db_in_turn;  // a doorbell was accepted during the current turn
    int unsigned n_ho;

    function new(int unsigned qpn);
        this.qpn = qpn;
        clear();
    endfunction

    // State after reset: IDLE, class 0, no doorbell
    function void clear();
        cls = 2'd0;
        old_cls.delete();
        old_cyc.delete();
        has_db = 1'b0;
        latest = 16'd0;
        hist_pi.delete();
        hist_cyc.delete();
        done_idx        = 16'd0;
        in_turn         = 1'b0;
        ho_pi           = 16'd0;
        ho_cycle        = 0;
        last_turn_cycle = 0;
        last_reason     = `OMR_TURN_DRAINED;
        may             = 1'b0;
        maybe_parked    = 1'b0;
        wake_since_turn = 1'b0;
        db_in_turn      = 1'b0;
        n_ho            = 0;
    endfunction
endclass
