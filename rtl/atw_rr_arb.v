// Round-robin arbiter

module atw_rr_arb #(
    parameter N       = 2,
    parameter INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [      N-1:0] req,
    input  wire               advance,
    output reg  [      N-1:0] grant,
    output reg  [INDEX_W-1:0] grant_index,
    output wire               grant_valid
);

    localparam integer LAST = N - 1;
    localparam [INDEX_W-1:0] LAST_INDEX = LAST[INDEX_W-1:0];

    reg     [INDEX_W-1:0] pointer_reg;
    reg     [INDEX_W-1:0] pointer_next;
    reg                   found;

    integer               step;
    integer               candidate;

    // Search from the pointer upwards
    always @(*) begin
        grant       = {N{1'b0}};
        grant_index = {INDEX_W{1'b0}};
        found       = 1'b0;
        for (step = 0; step < N; step = step + 1) begin
            candidate = {{(32 - INDEX_W) {1'b0}}, pointer_reg} + step;
            if (candidate >= N) begin
                candidate = candidate - N;
            end
            if (!found && req[candidate]) begin
                found            = 1'b1;
                grant[candidate] = 1'b1;
                grant_index      = candidate[INDEX_W-1:0];
            end
        end
    end

    assign grant_valid = found;

    // Move past the granted requester
    always @(*) begin
        pointer_next = pointer_reg;
        if (advance && found) begin
            if (grant_index == LAST_INDEX) begin
                pointer_next = {INDEX_W{1'b0}};
            end else begin
                pointer_next = grant_index + 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            pointer_reg <= {INDEX_W{1'b0}};
        end else begin
            pointer_reg <= pointer_next;
        end
    end

endmodule
