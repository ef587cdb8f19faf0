// tb_key_pkg: the classes of the key and translation unit test, one per file, on top of
// omr_dv_pkg.
package tb_key_pkg;
    import omr_dv_pkg::*;
    `include "omr_defs.vh"
    `include "key_req.sv"
    `include "key_mem.sv"
    `include "key_model.sv"
    `include "key_test.sv"
endpackage
