// Round-robin arbiter proof harness

module atw_rr_arb_fv #(
    parameter N = 3
) (
    input wire         clk,
    input wire         rst_n,
    input wire [N-1:0] req,
    input wire         advance
);

    localparam INDEX_W = (N > 1) ? $clog2(N) : 1;

    wire [      N-1:0] grant;
    wire [INDEX_W-1:0] grant_index;
    wire               grant_valid;

    atw_rr_arb #(
        .N(N)
    ) dut (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (req),
        .advance    (advance),
        .grant      (grant),
        .grant_index(grant_index),
        .grant_valid(grant_valid)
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

    // Hold each request until it is served, as every client does
    reg [N-1:0] held_reg;

    always @(posedge clk) begin
        held_reg <= req & ~(grant & {N{advance}});
    end

    always @(*) begin
        if (started_reg && rst_n) begin
            assume ((held_reg & ~req) == {N{1'b0}});
        end
    end

    // Count the grants to others while a request waits
    reg [8*N-1:0] passed_reg;

    integer i;

    always @(posedge clk) begin
        for (i = 0; i < N; i = i + 1) begin
            if (!rst_n || !req[i] || (grant[i] && advance)) begin
                passed_reg[8*i+:8] <= 8'd0;
            end else if (grant_valid && advance) begin
                passed_reg[8*i+:8] <= passed_reg[8*i+:8] + 8'd1;
            end
        end
    end

    // Check the grant
    always @(*) begin
        if (started_reg && rst_n) begin
            assert ((grant & (grant - 1'b1)) == {N{1'b0}});
            assert ((grant & ~req) == {N{1'b0}});
            assert (grant_valid == (req != {N{1'b0}}));
            assert (grant_valid == (grant != {N{1'b0}}));
            for (i = 0; i < N; i = i + 1) begin
                assert (!grant[i] || (grant_index == i));
                assert (passed_reg[8*i+:8] <= N - 1);
            end
        end
    end

endmodule
