// omr_txb_writer_chk: bound checker of omr_txb_writer. Gather data of each class is taken only
// while a job of that class is in its payload phase and never in a flush cycle; the join FIFOs of the checksum completion are
// never pushed while full.
`default_nettype none

module omr_txb_writer_chk (
    input wire clk,
    input wire rst,
    input wire s_rd_data_valid,
    input wire s_rd_data_ready,
    input wire s_rsp_rd_data_valid,
    input wire s_rsp_rd_data_ready,
    input wire job_rsp_reg,
    input wire flush_reg,
    input wire in_bth
);

    a_data_phase :
    assert property (@(posedge clk) disable iff (rst)
        s_rd_data_valid && s_rd_data_ready |-> !flush_reg && !in_bth)
    else $error("omr_txb_writer: gather beat taken outside the payload phase");

    a_rsp_data_phase :
    assert property (@(posedge clk) disable iff (rst)
        s_rsp_rd_data_valid && s_rsp_rd_data_ready |-> !flush_reg && !in_bth && job_rsp_reg)
    else $error("omr_txb_writer: read-response gather beat taken outside its payload phase");

    a_req_data_class :
    assert property (@(posedge clk) disable iff (rst)
        s_rd_data_valid && s_rd_data_ready |-> !job_rsp_reg)
    else $error("omr_txb_writer: request gather beat taken for a read-response message");

    a_info_room :
    assert property (@(posedge clk) disable iff (rst)
        u_final.u_info_fifo.s_valid |-> u_final.u_info_fifo.s_ready)
    else $error("omr_txb_writer: checksum join FIFO (info) overflow");

    a_crc_room :
    assert property (@(posedge clk) disable iff (rst)
        u_final.u_crc_fifo.s_valid |-> u_final.u_crc_fifo.s_ready)
    else $error("omr_txb_writer: checksum join FIFO (CRC) overflow");

    a_sum_room :
    assert property (@(posedge clk) disable iff (rst)
        u_final.u_sum_fifo.s_valid |-> u_final.u_sum_fifo.s_ready)
    else $error("omr_txb_writer: checksum join FIFO (sum) overflow");

endmodule

bind omr_txb_writer omr_txb_writer_chk u_omr_txb_writer_chk (.*);

`default_nettype wire
