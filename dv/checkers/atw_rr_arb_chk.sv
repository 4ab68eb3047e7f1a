// Round-robin arbiter checker

module atw_rr_arb_chk #(
    parameter N       = 2,
    parameter INDEX_W = 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic [      N-1:0] req,
    input logic               advance,
    input logic [      N-1:0] grant,
    input logic [INDEX_W-1:0] grant_index,
    input logic               grant_valid
);

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // One grant at most, only to a requester
    assert property ($onehot0(grant))
        else $error("atw_rr_arb: more than one grant %b", grant);
    assert property ((grant & ~req) == '0)
        else $error("atw_rr_arb: grant %b without a request %b", grant, req);
    assert property (grant_valid == (req != '0) && grant_valid == (grant != '0))
        else $error("atw_rr_arb: grant_valid does not follow the requests");
    assert property (grant_valid |-> grant[grant_index])
        else $error("atw_rr_arb: grant_index %0d does not name the grant", grant_index);

    // A held request sees at most N - 1 other grants taken before its own
    logic [7:0] passed[N];

    always_ff @(posedge clk) begin
        for (int i = 0; i < N; i++) begin
            if (!rst_n || !req[i] || (grant[i] && advance)) begin
                passed[i] <= '0;
            end else if (grant_valid && advance) begin
                passed[i] <= passed[i] + 1'b1;
            end
        end
    end

    generate
        for (genvar i = 0; i < N; i++) begin : g_fair
            assert property (passed[i] <= N - 1)
                else $error("atw_rr_arb: request %0d passed over %0d times", i, passed[i]);
        end
    endgenerate

endmodule

bind atw_rr_arb atw_rr_arb_chk #(
    .N      (N),
    .INDEX_W(INDEX_W)
) u_atw_rr_arb_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .advance    (advance),
    .grant      (grant),
    .grant_index(grant_index),
    .grant_valid(grant_valid)
);
