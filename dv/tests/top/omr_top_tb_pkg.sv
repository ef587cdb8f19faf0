// omr_top_tb_pkg: the firmware agent, reference model, scoreboard and coverage classes
// (dv/env/fw, model, sb, cov) and the top-level environment and tests (dv/tests/top), one class
// per file, in dependency order, on the class library omr_dv_pkg. Compile with
// +incdir+rtl/include +incdir+dv/env +incdir+dv/tests/top +incdir+dv/tests/cases.
package omr_top_tb_pkg;
    import omr_dv_pkg::*;
    `include "omr_defs.vh"

    typedef class omr_ref_msg;

    // The virtual interface bundle of tb_top for configuration cfg
    `define OMR_TB_VIFS_T(cfg) \
    omr_top_vifs #(`OMR_CFG_SEL(cfg, 512, 128), `OMR_CFG_SEL(cfg, 5, 3), `OMR_CFG_SEL(cfg, 6, 3))

    // Firmware agent
    `include "fw/omr_mem_access.sv"
    `include "fw/omr_mem_access_axi.sv"
    `include "fw/omr_fw_alloc.sv"
    `include "fw/omr_fw_wqe.sv"
    `include "fw/omr_cqe.sv"
    `include "fw/omr_fw_qp.sv"
    `include "fw/omr_fw_cq.sv"
    `include "fw/omr_fw_agent.sv"
    // Reference model (the responder model decodes frames with omr_wire_pkt)
    `include "sb/omr_wire_pkt.sv"
    `include "model/omr_ref_pkt.sv"
    `include "model/omr_ref_msg.sv"
    `include "model/omr_ref_resp.sv"
    `include "model/omr_ref_model.sv"
    // Coverage and scoreboard
    `include "cov/omr_top_cov.sv"
    `include "sb/omr_mem_region.sv"
    `include "sb/omr_region_map.sv"
    `include "sb/omr_e2e_sb.sv"
    // Register table generated from the SystemRDL source
    `include "reg_table.svh"
    // Environment and tests
    `include "omr_top_vifs.sv"
    `include "omr_top_link.sv"
    `include "omr_top_env.sv"
    `include "omr_top_test.sv"
    `include "mac/omr_frame_builder.sv"
    `include "write_basic_test.sv"
    `include "write_imm_test.sv"
    `include "write_random_test.sv"
    `include "write_backpressure_test.sv"
    `include "write_reset_test.sv"
    `include "rx_malformed_test.sv"
    `include "regs_check_test.sv"
    `include "trace_test.sv"
    `include "lat_doorbell_test.sv"
    `include "lat_ack_test.sv"
    `include "tput_4k_64qp_test.sv"
    `include "tput_64b_256qp_test.sv"
    `include "tput_ctx_miss_test.sv"
    `include "rx_inject_test.sv"
    `include "rx_protocol_test.sv"
    `include "rx_refuse_test.sv"
    `include "write_dup_reorder_test.sv"
    `include "write_loss_test.sv"
    `include "axi_err_test.sv"
    `include "cq_overflow_test.sv"
    `include "irq_aeq_test.sv"
    `include "write_reset_cut_test.sv"
    `include "sim_write_test.sv"
    `include "rate_limit_test.sv"
    `include "sched_drr_test.sv"
    `include "sched_cls_change_test.sv"
    `include "driver_write_test.sv"
    `include "send_basic_test.sv"
    `include "send_random_test.sv"
    `include "send_rnr_test.sv"
    `include "retx_random_test.sv"
    `include "retx_exhaust_test.sv"
    `include "tput_sr_loss_test.sv"
    `include "read_resp_test.sv"
    `include "read_dup_test.sv"
    `include "rdsmoke_test.sv"
    `include "read_req_test.sv"
    `include "read_dup_release_test.sv"
    `include "park_recreate_test.sv"
    `include "retx_arm_lost_test.sv"
    `include "retx_exhaust_many_test.sv"
    `include "read_long_test.sv"
    `include "read_fence_sr_test.sv"
    `include "sr_rnr_resend_test.sv"
    `include "tput_64b_db_test.sv"
    `include "rx_inject_err_test.sv"
    `include "resp_serr_multi_test.sv"
    `include "rwqe_slot_leak_test.sv"
    `include "send_sr_resync_test.sv"
    `include "resp_err_cqe_test.sv"
    `include "read_after_write_test.sv"
    `include "read_gather_err_test.sv"
    `include "resp_recreate_psn_test.sv"
    `include "aeq_full_test.sv"
    `include "ctx_poison_test.sv"
    `include "rx_cut_test.sv"
endpackage
