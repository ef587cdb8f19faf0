// tb_raw_if: the ports of the raw-queue RX steering unit for its unit test (Raw-queue RX
// steering, Ports): configuration, header records, steering results, register-side write and
// read ports. The tag is 16 bits here; the top module connects the low TAG_W bits. Testbench
// classes sample at the rising edge and drive with nonblocking assignments after it.
interface tb_raw_if (
    input logic clk,
    input logic rst
);
    // Configuration
    logic [    15:0] cfg_udp_port;
    // Frame header records
    logic            hdr_valid;
    logic [8*82-1:0] hdr_data;
    logic [    15:0] hdr_len;
    logic            hdr_err;
    logic [    15:0] hdr_tag;
    // Steering results
    logic            steer_valid;
    logic [    15:0] steer_tag;
    logic [     2:0] steer_class;
    logic            steer_raw;
    logic [     7:0] steer_queue;
    logic [    31:0] steer_hash;
    // Register-side write port
    logic            reg_wr_valid;
    logic            reg_wr_ready;
    logic [     5:0] reg_wr_addr;
    logic [    31:0] reg_wr_data;
    // Register-side read port
    logic            reg_rd_valid;
    logic [     5:0] reg_rd_addr;
    logic            reg_rd_ack;
    logic [    31:0] reg_rd_data;
endinterface
