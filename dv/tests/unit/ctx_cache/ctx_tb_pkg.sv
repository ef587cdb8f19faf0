// ctx_tb_pkg: the classes of the context cache unit test, one per file, in dependency order, on
// top of omr_dv_pkg.
package ctx_tb_pkg;
    import omr_dv_pkg::*;
    `include "omr_defs.vh"
    `include "ctx_tb_cfg.sv"
    `include "ctx_req.sv"
    `include "ctx_dram.sv"
    `include "ctx_line_hist.sv"
    `include "ctx_model.sv"
    `include "ctx_coverage.sv"
    `include "ctx_dma_job.sv"
    `include "ctx_dma_responder.sv"
    `include "ctx_stim.sv"
    `include "ctx_client_driver.sv"
    `include "ctx_scoreboard.sv"
    `include "ctx_monitor.sv"
    `include "ctx_env.sv"
    `include "ctx_test_base.sv"
    `include "ctx_random_test.sv"
    `include "ctx_race_test.sv"
    `include "ctx_reset_test.sv"
    `include "ctx_tput_test.sv"
    `include "ctx_noblock_test.sv"
    `include "ctx_err_test.sv"
    `include "ctx_spill_test.sv"
    `include "ctx_poison_many_test.sv"
endpackage
