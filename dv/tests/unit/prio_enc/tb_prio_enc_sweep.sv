// tb_prio_enc_sweep: every parameter set of the prio_enc test list in one build. One
// tb_prio_enc instance per set (N, MSB_FIRST), all idle; +n=N +msb_first=M picks the one that
// runs (its checks, its TEST PASSED / TEST FAILED line, $finish). A set not built here fails.
module tb_prio_enc_sweep;
    localparam int NSETS = 9;
    localparam int SET_N[NSETS] = '{2, 5, 8, 12, 33, 64, 100, 128, 512};

    int n = 0;
    int msb_first = 0;
    bit found = 1'b0;
    bit args_read = 1'b0;

    for (genvar i = 0; i < NSETS; i++) begin : g_set
        for (genvar m = 0; m < 2; m++) begin : g_msb
            tb_prio_enc #(
                .N        (SET_N[i]),
                .MSB_FIRST(m),
                .AUTO_RUN (0)
            ) u_tb ();

            initial begin
                wait (args_read);
                if (n == SET_N[i] && msb_first == m) begin
                    found = 1'b1;
                    u_tb.run_all();
                end
            end
        end
    end

    initial begin
        void'($value$plusargs("n=%d", n));
        void'($value$plusargs("msb_first=%d", msb_first));
        args_read = 1'b1;
        #1;
        if (!found) begin
            $display("TEST FAILED: no parameter set N=%0d MSB_FIRST=%0d in tb_prio_enc_sweep", n,
                     msb_first);
            $finish;
        end
    end
endmodule
