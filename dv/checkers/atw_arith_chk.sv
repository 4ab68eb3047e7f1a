// Arithmetic engine checker

module atw_arith_chk #(
    parameter NUM_MUL = 7,
    parameter NUM_DIV = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic [NUM_MUL-1:0] mul_req_valid,
    input logic [NUM_MUL-1:0] mul_req_ready,
    input logic [NUM_MUL-1:0] mul_rsp_valid,
    input logic [NUM_DIV-1:0] div_req_valid,
    input logic [NUM_DIV-1:0] div_req_ready,
    input logic [NUM_DIV-1:0] div_rsp_valid
);

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    wire [NUM_MUL-1:0] mul_accepted = mul_req_valid & mul_req_ready;
    wire [NUM_DIV-1:0] div_accepted = div_req_valid & div_req_ready;

    // One issue and one response per class and cycle
    assert property ($onehot0(mul_req_ready))
        else $error("atw_arith: more than one multiply grant");
    assert property ($onehot0(mul_rsp_valid))
        else $error("atw_arith: more than one multiply response");
    assert property ($onehot0(div_req_ready))
        else $error("atw_arith: more than one divide grant");
    assert property ($onehot0(div_rsp_valid))
        else $error("atw_arith: more than one divide response");

    // Every multiply answers its own client four cycles after acceptance
    assert property (##4 (mul_rsp_valid == $past(mul_accepted, 4)))
        else $error("atw_arith: multiply responses %b do not match requests accepted four cycles earlier", mul_rsp_valid);

    // A multiply is granted whenever one is requested
    assert property ((mul_req_valid != '0) && $past(rst_n) |-> (mul_req_ready != '0))
        else $error("atw_arith: multiply request waited with the multiplier free");

    // Divides: one outstanding, answered within 52 cycles, never unrequested
    logic [NUM_DIV-1:0] div_owner;
    int                 div_age;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            div_owner <= '0;
            div_age <= 0;
        end else begin
            if (div_accepted != '0) begin
                div_owner <= div_accepted;
                div_age <= 0;
            end else if (div_rsp_valid != '0) begin
                div_owner <= '0;
            end else if (div_owner != '0) begin
                div_age <= div_age + 1;
            end
        end
    end

    assert property ((div_rsp_valid != '0) |-> (div_rsp_valid == div_owner))
        else $error("atw_arith: divide response %b without a matching request", div_rsp_valid);
    assert property ((div_accepted != '0) |-> (div_owner == '0) || (div_rsp_valid != '0))
        else $error("atw_arith: second divide accepted while one is outstanding");
    assert property ((div_owner != '0) |-> (div_age < 52))
        else $error("atw_arith: divide took longer than 52 cycles");

endmodule

bind atw_arith atw_arith_chk #(
    .NUM_MUL(NUM_MUL),
    .NUM_DIV(NUM_DIV)
) u_atw_arith_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .mul_req_valid(mul_req_valid),
    .mul_req_ready(mul_req_ready),
    .mul_rsp_valid(mul_rsp_valid),
    .div_req_valid(div_req_valid),
    .div_req_ready(div_req_ready),
    .div_rsp_valid(div_rsp_valid)
);
