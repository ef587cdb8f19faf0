// tb_retx_timer_pkg: the classes of the timer wheel unit test, one per file, on top of
// omr_dv_pkg.
package tb_retx_timer_pkg;
    import omr_dv_pkg::*;
    `include "omr_defs.vh"
    `include "tmr_model.sv"
    `include "tmr_ports.sv"
    `include "tmr_test.sv"
endpackage
