// FIFO proof harness

module atw_fifo_fv #(
    parameter WIDTH = 4,
    parameter DEPTH = 4,
    parameter ENDS_ONLY = 0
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

    atw_fifo #(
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
        .ENDS_ONLY(ENDS_ONLY)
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

    // Check that the head is shown exactly when not empty
    always @(*) begin
        if (checking) begin
            assert (m_valid == (level != 0));
        end
    end

endmodule
