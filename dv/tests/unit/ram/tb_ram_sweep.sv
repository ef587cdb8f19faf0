// tb_ram_sweep: every (WIDTH, DEPTH) set of a RAM test list in one build. One idle tb_ram_sp and
// one idle tb_ram_1r1w instance per set; +ram=sp|1r1w +width=W +depth=D picks the one that runs
// (its checks, its TEST PASSED / TEST FAILED line, $finish). A set not built here fails.
// ASAP7 = 0: the behavioural arrays' sets (dv/tests/unit/ram); 1: the ASAP7 macro sets
// (dv/tests/unit/ram/asap7, compiled with OMR_ASAP7_MACROS).
module tb_ram_sweep #(
    parameter bit ASAP7 = 0
);
    localparam int NSP = ASAP7 ? 6 : 5;
    localparam int NRW = ASAP7 ? 7 : 5;
    // Sets, padded to MAXS entries; only the first NSP / NRW are built
    localparam int MAXS = 7;
    localparam int SP_W[MAXS] = ASAP7 ? '{32, 64, 39, 512, 20, 8, 0} : '{8, 1, 33, 64, 512, 0, 0};
    localparam int SP_D[MAXS] = ASAP7 ?
    '{256, 512, 2048, 1024, 300, 64, 0}
    : '{16, 2, 100, 1024, 64, 0, 0};
    localparam int RW_W[MAXS] = ASAP7 ? '{64, 64, 32, 512, 20, 39, 46} : '{8, 1, 33, 64, 512, 0, 0};
    localparam int RW_D[MAXS] = ASAP7 ?
    '{128, 256, 512, 256, 300, 2048, 32}
    : '{16, 2, 100, 1024, 64, 0, 0};

    string ram = "";
    int    width = 0;
    int    depth = 0;
    bit    found = 1'b0;
    bit    args_read = 1'b0;

    for (genvar i = 0; i < NSP; i++) begin : g_sp
        tb_ram_sp #(
            .WIDTH   (SP_W[i]),
            .DEPTH   (SP_D[i]),
            .AUTO_RUN(0)
        ) u_tb ();

        initial begin
            wait (args_read);
            if (ram == "sp" && width == SP_W[i] && depth == SP_D[i]) begin
                found = 1'b1;
                u_tb.run_all();
            end
        end
    end

    for (genvar i = 0; i < NRW; i++) begin : g_rw
        tb_ram_1r1w #(
            .WIDTH   (RW_W[i]),
            .DEPTH   (RW_D[i]),
            .AUTO_RUN(0)
        ) u_tb ();

        initial begin
            wait (args_read);
            if (ram == "1r1w" && width == RW_W[i] && depth == RW_D[i]) begin
                found = 1'b1;
                u_tb.run_all();
            end
        end
    end

    initial begin
        void'($value$plusargs("ram=%s", ram));
        void'($value$plusargs("width=%d", width));
        void'($value$plusargs("depth=%d", depth));
        args_read = 1'b1;
        #1;
        if (!found) begin
            $display("TEST FAILED: no RAM set %s WIDTH=%0d DEPTH=%0d in tb_ram_sweep", ram, width,
                     depth);
            $finish;
        end
    end
endmodule
