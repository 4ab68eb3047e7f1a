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
        .s_data (s_data),
        .m_valid(m_valid),
        .m_ready(m_ready),
        .m_data (m_data),
        .level  (level)
    );

    wire checking;

    atw_queue_fv #(
        .WIDTH    (WIDTH),
        .DEPTH    (DEPTH),
        .ENDS_ONLY(0)
    ) u_check (
        .clk     (clk),
        .rst_n   (rst_n),
        .clear   (clear),
        .s_valid (s_valid),
        .s_ready (s_ready),
        .s_data  (s_data),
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
        quiet_reg <= rst_n && !clear && !(s_valid && s_ready);
    end

    // Check that the head is shown after any cycle without a push
    always @(*) begin
        if (checking && quiet_reg) begin
            assert (m_valid == (level != 0));
        end
    end

endmodule
