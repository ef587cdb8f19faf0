// tb_raw_steer_pkg: the classes of the raw steering unit test, one per file, on top of
// omr_dv_pkg.
package tb_raw_steer_pkg;
    import omr_dv_pkg::*;
    `include "raw_toeplitz.sv"
    `include "raw_frame.sv"
    `include "raw_model.sv"
    `include "raw_test.sv"
endpackage
