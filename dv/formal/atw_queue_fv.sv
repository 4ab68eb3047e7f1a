// Queue order checker for proof harnesses

module atw_queue_fv #(
    parameter WIDTH     = 4,
    parameter DEPTH     = 4,
    parameter ENDS_ONLY = 0,
    parameter LEVEL_W   = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               clear,
    input  wire               s_valid,
    input  wire               s_ready,
    input  wire [  WIDTH-1:0] s_data,
    input  wire               m_valid,
    input  wire               m_ready,
    input  wire [  WIDTH-1:0] m_data,
    input  wire [LEVEL_W-1:0] level,
    input  wire               mark,
    output wire               checking
);

    // Start in reset
    reg started_reg = 1'b0;

    always @(posedge clk) begin
        started_reg <= 1'b1;
    end

    always @(*) begin
        if (!started_reg) begin
            assume (!rst_n);
        end
    end

    assign checking = started_reg && rst_n;

    wire push = s_valid && s_ready;
    wire pop = m_valid && m_ready;

    // Count the entries independently
    reg [7:0] count_reg;

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            count_reg <= 8'd0;
        end else begin
            count_reg <= count_reg + {7'd0, push} - {7'd0, pop};
        end
    end

    // Follow one chosen entry from its push to its pop. The entries ahead of
    // it are counted down by the pops, so the pop that finds none ahead must
    // return the chosen data.
    reg             tracking_reg;
    reg [WIDTH-1:0] tracked_data_reg;
    reg [      7:0] ahead_reg;

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            tracking_reg <= 1'b0;
            ahead_reg    <= 8'd0;
        end else if (!tracking_reg) begin
            if (push && mark) begin
                tracking_reg     <= 1'b1;
                tracked_data_reg <= s_data;
                ahead_reg        <= count_reg - {7'd0, pop};
            end
        end else if (pop) begin
            if (ahead_reg == 8'd0) begin
                tracking_reg <= 1'b0;
            end else begin
                ahead_reg <= ahead_reg - 8'd1;
            end
        end
    end

    // Check flow control, level and order
    always @(*) begin
        if (checking) begin
            assert (s_ready == (!clear && (level != DEPTH)));
            assert (level <= DEPTH);
            assert ({{(8 - LEVEL_W) {1'b0}}, level} == count_reg);
            assert (!m_valid || (level != 0));
            assert (!tracking_reg || (ahead_reg < count_reg));
            if (tracking_reg && pop && (ahead_reg == 8'd0)) begin
                if (ENDS_ONLY) begin
                    assert ((m_data[0] == tracked_data_reg[0]) && (m_data[WIDTH-1] == tracked_data_reg[WIDTH-1]));
                end else begin
                    assert (m_data == tracked_data_reg);
                end
            end
        end
        if (!rst_n) begin
            assert (!s_ready);
        end
    end

endmodule
