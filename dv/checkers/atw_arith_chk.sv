// Arithmetic engine checker

module atw_arith_chk #(
    parameter NUM_MUL = 7,
    parameter NUM_DIV = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic [NUM_MUL-1:0] mul_req_valid,
    input logic [NUM_MUL-1:0] mul_req_ready,
    input logic [NUM_MUL*8-1:0] mul_req_tag,
    input logic [NUM_MUL-1:0] mul_rsp_valid,
    input logic [        7:0] mul_rsp_tag,
    input logic [NUM_DIV-1:0] div_req_valid,
    input logic [NUM_DIV-1:0] div_req_ready,
    input logic [NUM_DIV*8-1:0] div_req_tag,
    input logic [NUM_DIV-1:0] div_rsp_valid,
    input logic [        7:0] div_rsp_tag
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

    // Grants go to requesters only
    assert property ((mul_req_ready & ~mul_req_valid) == '0)
        else $error("atw_arith: multiply grant %b without a request", mul_req_ready);
    assert property ((div_req_ready & ~div_req_valid) == '0)
        else $error("atw_arith: divide grant %b without a request", div_req_ready);

    // Each response carries the tag of its own request
    logic [7:0] mul_accepted_tag;
    logic [7:0] div_accepted_tag;

    always_comb begin
        mul_accepted_tag = '0;
        for (int i = 0; i < NUM_MUL; i++) begin
            if (mul_accepted[i]) begin
                mul_accepted_tag = mul_req_tag[i*8+:8];
            end
        end
        div_accepted_tag = '0;
        for (int i = 0; i < NUM_DIV; i++) begin
            if (div_accepted[i]) begin
                div_accepted_tag = div_req_tag[i*8+:8];
            end
        end
    end

    assert property ((mul_accepted != '0) |-> ##4 (mul_rsp_tag == $past(mul_accepted_tag, 4)))
        else $error("atw_arith: multiply response tag %h is not the tag of its request", mul_rsp_tag);

    // Every client is accepted within the longest wait of its class
    int mul_wait[NUM_MUL];
    int div_wait[NUM_DIV];

    always_ff @(posedge clk) begin
        for (int i = 0; i < NUM_MUL; i++) begin
            mul_wait[i] <= (!rst_n || !mul_req_valid[i] || mul_req_ready[i]) ? 0 : mul_wait[i] + 1;
        end
        for (int i = 0; i < NUM_DIV; i++) begin
            div_wait[i] <= (!rst_n || !div_req_valid[i] || div_req_ready[i]) ? 0 : div_wait[i] + 1;
        end
    end

    generate
        for (genvar i = 0; i < NUM_MUL; i++) begin : g_mul_wait
            assert property (mul_wait[i] <= NUM_MUL - 1)
                else $error("atw_arith: multiply client %0d waited %0d cycles", i, mul_wait[i]);
        end
        for (genvar i = 0; i < NUM_DIV; i++) begin : g_div_wait
            assert property (div_wait[i] <= NUM_DIV * 51)
                else $error("atw_arith: divide client %0d waited %0d cycles", i, div_wait[i]);
        end
    endgenerate

    // A multiply is granted whenever one is requested
    assert property ((mul_req_valid != '0) && $past(rst_n) |-> (mul_req_ready != '0))
        else $error("atw_arith: multiply request waited with the multiplier free");

    // Divides: one outstanding, answered within 52 cycles, never unrequested
    logic [NUM_DIV-1:0] div_owner;
    logic [        7:0] div_tag;
    int                 div_age;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            div_owner <= '0;
            div_age <= 0;
        end else begin
            if (div_accepted != '0) begin
                div_owner <= div_accepted;
                div_tag <= div_accepted_tag;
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
    assert property ((div_rsp_valid != '0) |-> (div_age == 50) && (div_rsp_tag == div_tag))
        else $error("atw_arith: divide response after %0d cycles or with tag %h, not 51 cycles and %h",
                    div_age + 1, div_rsp_tag, div_tag);

endmodule

bind atw_arith atw_arith_chk #(
    .NUM_MUL(NUM_MUL),
    .NUM_DIV(NUM_DIV)
) u_atw_arith_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .mul_req_valid(mul_req_valid),
    .mul_req_ready(mul_req_ready),
    .mul_req_tag  (mul_req_tag),
    .mul_rsp_valid(mul_rsp_valid),
    .mul_rsp_tag  (mul_rsp_tag),
    .div_req_valid(div_req_valid),
    .div_req_ready(div_req_ready),
    .div_req_tag  (div_req_tag),
    .div_rsp_valid(div_rsp_valid),
    .div_rsp_tag  (div_rsp_tag)
);
