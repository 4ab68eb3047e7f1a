// Timestamp store proof harness

module atw_tsu_store_fv #(
    parameter WIDTH = 4,
    parameter DEPTH = 4
) (
    input wire             clk,
    input wire             rst_n,
    input wire             clear,
    input wire             s_valid,
    input wire [WIDTH-1:0] s_data,
    input wire             s_commit,
    input wire             m_ready,
    input wire             mark
);

    localparam LEVEL_W = $clog2(DEPTH + 1);

    wire               s_ready;
    wire               m_valid;
    wire [  WIDTH-1:0] m_data;
    wire [LEVEL_W-1:0] level;

    atw_tsu_store #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) dut (
        .clk    (clk),
        .rst_n  (rst_n),
        .clear  (clear),
        .s_valid(s_valid),
        .s_ready(s_ready),
        .s_data  (s_data),
        .s_commit(s_commit),
        .m_valid (m_valid),
        .m_ready (m_ready),
        .m_data  (m_data),
        .level   (level)
    );

    // Keep the slot written since the last commit. The caller commits only
    // such a slot, so the queue checker sees the commit as the push.
    wire             write = s_valid && s_ready;
    reg              written_reg;
    reg  [WIDTH-1:0] written_data_reg;

    always @(posedge clk) begin
        if (!rst_n || clear || s_commit) begin
            written_reg <= 1'b0;
        end else if (write) begin
            written_reg      <= 1'b1;
            written_data_reg <= s_data;
        end
    end

    always @(*) begin
        if (s_commit) begin
            assume (written_reg || write);
        end
    end

    wire             push = s_commit && !clear;
    wire [WIDTH-1:0] push_data = write ? s_data : written_data_reg;
    wire             checking;

    atw_queue_fv #(
        .WIDTH    (WIDTH),
        .DEPTH    (DEPTH),
        .ENDS_ONLY(0)
    ) u_check (
        .clk     (clk),
        .rst_n   (rst_n),
        .clear   (clear),
        .s_valid (push),
        .s_ready (s_ready),
        .s_data  (push_data),
        .m_valid (m_valid),
        .m_ready (m_ready),
        .m_data  (m_data),
        .level   (level),
        .mark    (mark),
        .checking(checking)
    );

    // Note whether the last cycle could hold the head fetch back
    reg quiet_reg;

    always @(posedge clk) begin
        quiet_reg <= rst_n && !clear && !write && !push;
    end

    // Check that the head is shown after any cycle without a write or commit
    always @(*) begin
        if (checking && quiet_reg) begin
            assert (m_valid == (level != 0));
        end
    end

endmodule
