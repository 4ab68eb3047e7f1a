// Arithmetic engine proof harness

`include "atw_defs.vh"

module atw_arith_fv #(
    parameter NUM_MUL   = 3,
    parameter NUM_DIV   = 2,
    parameter CHECK_MUL = 1,
    parameter CHECK_DIV = 1,
    parameter QUIET_EXIT = 1
) (
    input wire clk,
    input wire rst_n,

    input wire [                 NUM_MUL-1:0] mul_req_valid,
    input wire [    NUM_MUL*`ATW_MUL_A_W-1:0] mul_req_a,
    input wire [    NUM_MUL*`ATW_MUL_B_W-1:0] mul_req_b,
    input wire [NUM_MUL*`ATW_ARITH_TAG_W-1:0] mul_req_tag,

    input wire [                 NUM_DIV-1:0] div_req_valid,
    input wire [    NUM_DIV*`ATW_DIV_N_W-1:0] div_req_num,
    input wire [    NUM_DIV*`ATW_DIV_D_W-1:0] div_req_den,
    input wire [NUM_DIV*`ATW_ARITH_TAG_W-1:0] div_req_tag
);

    localparam TAGW = `ATW_ARITH_TAG_W;
    localparam MUL_LATENCY = `ATW_MUL_LATENCY;
    localparam DIV_LATENCY = 51;
    localparam MUL_WAIT = NUM_MUL - 1;
    localparam DIV_WAIT = NUM_DIV * DIV_LATENCY;

    wire [         NUM_MUL-1:0] mul_req_ready;
    wire [         NUM_MUL-1:0] mul_rsp_valid;
    wire [    `ATW_MUL_P_W-1:0] mul_rsp_product;
    wire [            TAGW-1:0] mul_rsp_tag;
    wire [         NUM_DIV-1:0] div_req_ready;
    wire [         NUM_DIV-1:0] div_rsp_valid;
    wire [    `ATW_DIV_Q_W-1:0] div_rsp_quot;
    wire [    `ATW_DIV_D_W-1:0] div_rsp_rem;
    wire                        div_rsp_ovf;
    wire [            TAGW-1:0] div_rsp_tag;

    atw_arith #(
        .NUM_MUL(NUM_MUL),
        .NUM_DIV(NUM_DIV)
    ) dut (
        .clk            (clk),
        .rst_n          (rst_n),
        .mul_req_valid  (mul_req_valid),
        .mul_req_ready  (mul_req_ready),
        .mul_req_a      (mul_req_a),
        .mul_req_b      (mul_req_b),
        .mul_req_tag    (mul_req_tag),
        .mul_rsp_valid  (mul_rsp_valid),
        .mul_rsp_product(mul_rsp_product),
        .mul_rsp_tag    (mul_rsp_tag),
        .div_req_valid  (div_req_valid),
        .div_req_ready  (div_req_ready),
        .div_req_num    (div_req_num),
        .div_req_den    (div_req_den),
        .div_req_tag    (div_req_tag),
        .div_rsp_valid  (div_rsp_valid),
        .div_rsp_quot   (div_rsp_quot),
        .div_rsp_rem    (div_rsp_rem),
        .div_rsp_ovf    (div_rsp_ovf),
        .div_rsp_tag    (div_rsp_tag)
    );

    // Start in reset
    reg started_reg = 1'b0;
    reg out_of_reset_reg = 1'b0;

    always @(posedge clk) begin
        started_reg      <= 1'b1;
        out_of_reset_reg <= rst_n;
    end

    wire checking = started_reg && rst_n;

    wire [NUM_MUL-1:0] mul_accepted = mul_req_valid & mul_req_ready;
    wire [NUM_DIV-1:0] div_accepted = div_req_valid & div_req_ready;

    // Hold each request and its operands until it is accepted. Client
    // requests come from reset registers, so none is raised in reset or,
    // with QUIET_EXIT, in the first cycle after it.
    reg  [NUM_MUL-1:0] mul_held_reg;
    reg  [NUM_MUL*TAGW-1:0] mul_tag_held_reg;
    reg  [NUM_DIV-1:0] div_held_reg;
    reg  [NUM_DIV*TAGW-1:0] div_tag_held_reg;

    always @(posedge clk) begin
        mul_held_reg     <= rst_n ? (mul_req_valid & ~mul_req_ready) : {NUM_MUL{1'b0}};
        mul_tag_held_reg <= mul_req_tag;
        div_held_reg     <= rst_n ? (div_req_valid & ~div_req_ready) : {NUM_DIV{1'b0}};
        div_tag_held_reg <= div_req_tag;
    end

    integer i;

    always @(*) begin
        if (!started_reg) begin
            assume (!rst_n);
        end
        if (!(started_reg && rst_n && (out_of_reset_reg || !QUIET_EXIT))) begin
            assume (mul_req_valid == {NUM_MUL{1'b0}});
            assume (div_req_valid == {NUM_DIV{1'b0}});
        end
        assume ((mul_held_reg & ~mul_req_valid) == {NUM_MUL{1'b0}});
        assume ((div_held_reg & ~div_req_valid) == {NUM_DIV{1'b0}});
        for (i = 0; i < NUM_MUL; i = i + 1) begin
            if (mul_held_reg[i]) begin
                assume (mul_req_tag[i*TAGW+:TAGW] == mul_tag_held_reg[i*TAGW+:TAGW]);
            end
        end
        for (i = 0; i < NUM_DIV; i = i + 1) begin
            if (div_held_reg[i]) begin
                assume (div_req_tag[i*TAGW+:TAGW] == div_tag_held_reg[i*TAGW+:TAGW]);
            end
        end
    end

    // Expected multiply responses, one stage per cycle of latency
    reg  [MUL_LATENCY*NUM_MUL-1:0] mul_expect_reg;
    reg  [   MUL_LATENCY*TAGW-1:0] mul_expect_tag_reg;
    reg  [               TAGW-1:0] mul_accepted_tag;

    always @(*) begin
        mul_accepted_tag = {TAGW{1'b0}};
        for (i = 0; i < NUM_MUL; i = i + 1) begin
            if (mul_accepted[i]) begin
                mul_accepted_tag = mul_req_tag[i*TAGW+:TAGW];
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            mul_expect_reg <= {(MUL_LATENCY * NUM_MUL) {1'b0}};
        end else begin
            mul_expect_reg <= {mul_expect_reg[(MUL_LATENCY-1)*NUM_MUL-1:0], mul_accepted};
        end
        mul_expect_tag_reg <= {mul_expect_tag_reg[(MUL_LATENCY-1)*TAGW-1:0], mul_accepted_tag};
    end

    wire [NUM_MUL-1:0] mul_expect = mul_expect_reg[(MUL_LATENCY-1)*NUM_MUL+:NUM_MUL];
    wire [   TAGW-1:0] mul_expect_tag = mul_expect_tag_reg[(MUL_LATENCY-1)*TAGW+:TAGW];

    // Expected divide response, one in flight
    reg  [NUM_DIV-1:0] div_owner_reg;
    reg  [   TAGW-1:0] div_tag_reg;
    reg  [        5:0] div_age_reg;
    reg  [   TAGW-1:0] div_accepted_tag;

    always @(*) begin
        div_accepted_tag = {TAGW{1'b0}};
        for (i = 0; i < NUM_DIV; i = i + 1) begin
            if (div_accepted[i]) begin
                div_accepted_tag = div_req_tag[i*TAGW+:TAGW];
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            div_owner_reg <= {NUM_DIV{1'b0}};
            div_age_reg   <= 6'd0;
        end else if (div_accepted != {NUM_DIV{1'b0}}) begin
            div_owner_reg <= div_accepted;
            div_tag_reg   <= div_accepted_tag;
            div_age_reg   <= 6'd1;
        end else if (div_age_reg == DIV_LATENCY) begin
            div_owner_reg <= {NUM_DIV{1'b0}};
            div_age_reg   <= 6'd0;
        end else if (div_owner_reg != {NUM_DIV{1'b0}}) begin
            div_age_reg <= div_age_reg + 6'd1;
        end
    end

    wire div_due = (div_owner_reg != {NUM_DIV{1'b0}}) && (div_age_reg == DIV_LATENCY);

    // Count the cycles each client waits
    reg [8*NUM_MUL-1:0] mul_wait_reg;
    reg [8*NUM_DIV-1:0] div_wait_reg;

    always @(posedge clk) begin
        for (i = 0; i < NUM_MUL; i = i + 1) begin
            if (!rst_n || !mul_req_valid[i] || mul_req_ready[i]) begin
                mul_wait_reg[8*i+:8] <= 8'd0;
            end else begin
                mul_wait_reg[8*i+:8] <= mul_wait_reg[8*i+:8] + 8'd1;
            end
        end
        for (i = 0; i < NUM_DIV; i = i + 1) begin
            if (!rst_n || !div_req_valid[i] || div_req_ready[i]) begin
                div_wait_reg[8*i+:8] <= 8'd0;
            end else begin
                div_wait_reg[8*i+:8] <= div_wait_reg[8*i+:8] + 8'd1;
            end
        end
    end

    // Check the multiplier grants, responses, tags and waits
    always @(*) begin
        if (CHECK_MUL && !rst_n) begin
            assert (mul_req_ready == {NUM_MUL{1'b0}});
        end
        if (CHECK_MUL && checking) begin
            assert ((mul_req_ready & (mul_req_ready - 1'b1)) == {NUM_MUL{1'b0}});
            assert ((mul_req_ready & ~mul_req_valid) == {NUM_MUL{1'b0}});
            assert (mul_rsp_valid == mul_expect);
            assert ((mul_rsp_valid == {NUM_MUL{1'b0}}) || (mul_rsp_tag == mul_expect_tag));
            for (i = 0; i < NUM_MUL; i = i + 1) begin
                assert (mul_wait_reg[8*i+:8] <= MUL_WAIT);
            end
        end
    end

    // Check the divider grants, responses, tags and waits
    always @(*) begin
        if (CHECK_DIV && !rst_n) begin
            assert (div_req_ready == {NUM_DIV{1'b0}});
        end
        if (CHECK_DIV && checking) begin
            assert ((div_req_ready & (div_req_ready - 1'b1)) == {NUM_DIV{1'b0}});
            assert ((div_req_ready & ~div_req_valid) == {NUM_DIV{1'b0}});
            assert (div_rsp_valid == (div_due ? div_owner_reg : {NUM_DIV{1'b0}}));
            assert (!div_due || (div_rsp_tag == div_tag_reg));
            assert ((div_req_ready == {NUM_DIV{1'b0}}) || (div_owner_reg == {NUM_DIV{1'b0}}) || div_due);
            for (i = 0; i < NUM_DIV; i = i + 1) begin
                assert (div_wait_reg[8*i+:8] <= DIV_WAIT);
            end
        end
    end

    // Tie the expected responses to the pipeline and divider state, so the
    // checks above are inductive
    localparam MIW = (NUM_MUL > 1) ? $clog2(NUM_MUL) : 1;
    localparam DIW = (NUM_DIV > 1) ? $clog2(NUM_DIV) : 1;

    reg [8*NUM_MUL-1:0] mul_position;
    reg [8*NUM_DIV-1:0] div_position;
    reg [          7:0] div_left;

    always @(*) begin
        for (i = 0; i < NUM_MUL; i = i + 1) begin
            mul_position[8*i+:8] = (i >= dut.u_mul_arb.pointer_reg) ? i - dut.u_mul_arb.pointer_reg
                                                                    : i + NUM_MUL - dut.u_mul_arb.pointer_reg;
        end
        for (i = 0; i < NUM_DIV; i = i + 1) begin
            div_position[8*i+:8] = (i >= dut.u_div_arb.pointer_reg) ? i - dut.u_div_arb.pointer_reg
                                                                    : i + NUM_DIV - dut.u_div_arb.pointer_reg;
        end
        div_left = (div_owner_reg != {NUM_DIV{1'b0}}) ? DIV_LATENCY - div_age_reg : 8'd0;
    end

    always @(*) begin
        if (CHECK_MUL && started_reg) begin
            assert (dut.u_mul_arb.pointer_reg < NUM_MUL);
            assert (dut.mul1_client_reg == mul_expect_reg[0+:NUM_MUL]);
            assert (dut.mul2_client_reg == mul_expect_reg[NUM_MUL+:NUM_MUL]);
            assert (dut.mul3_client_reg == mul_expect_reg[2*NUM_MUL+:NUM_MUL]);
            assert (dut.mul4_client_reg == mul_expect_reg[3*NUM_MUL+:NUM_MUL]);
            assert ((dut.mul1_client_reg == {NUM_MUL{1'b0}}) || (dut.mul1_tag_reg == mul_expect_tag_reg[0+:TAGW]));
            assert ((dut.mul2_client_reg == {NUM_MUL{1'b0}}) || (dut.mul2_tag_reg == mul_expect_tag_reg[TAGW+:TAGW]));
            assert ((dut.mul3_client_reg == {NUM_MUL{1'b0}}) || (dut.mul3_tag_reg == mul_expect_tag_reg[2*TAGW+:TAGW]));
            assert ((dut.mul4_client_reg == {NUM_MUL{1'b0}}) || (dut.mul4_tag_reg == mul_expect_tag_reg[3*TAGW+:TAGW]));
            for (i = 0; i < NUM_MUL; i = i + 1) begin
                if (QUIET_EXIT) begin
                    assert (!mul_req_valid[i] || (mul_wait_reg[8*i+:8] + mul_position[8*i+:8] <= MUL_WAIT));
                end
                assert (mul_req_valid[i] || (mul_wait_reg[8*i+:8] == 8'd0));
            end
        end
        if (CHECK_DIV && started_reg) begin
            assert (dut.u_div_arb.pointer_reg < NUM_DIV);
            assert (div_age_reg <= DIV_LATENCY);
            assert ((div_owner_reg == {NUM_DIV{1'b0}}) == (div_age_reg == 6'd0));
            assert ((div_owner_reg & (div_owner_reg - 1'b1)) == {NUM_DIV{1'b0}});
            assert ((div_age_reg == 6'd0 || div_age_reg == DIV_LATENCY) == (dut.div_state_reg == 2'd0));
            assert ((div_age_reg == 6'd1) == (dut.div_state_reg == 2'd1));
            assert ((div_age_reg >= 6'd2 && div_age_reg <= 6'd49) == (dut.div_state_reg == 2'd2));
            assert ((div_age_reg == 6'd50) == (dut.div_state_reg == 2'd3));
            assert ((div_age_reg >= 6'd2 && div_age_reg <= 6'd50) ? (dut.div_count_reg == div_age_reg - 6'd2)
                                                                : (dut.div_count_reg == 6'd0));
            assert ((div_age_reg == 6'd0) || (dut.div_client_reg == div_owner_reg));
            assert ((div_age_reg == 6'd0) || (div_age_reg == DIV_LATENCY) || (dut.div_tag_reg == div_tag_reg));
            assert (dut.div_rsp_valid_reg == (div_due ? div_owner_reg : {NUM_DIV{1'b0}}));
            for (i = 0; i < NUM_DIV; i = i + 1) begin
                assert (!div_req_valid[i] || (div_wait_reg[8*i+:8] + div_left + DIV_LATENCY * div_position[8*i+:8] <= DIV_WAIT));
                assert (div_req_valid[i] || (div_wait_reg[8*i+:8] == 8'd0));
            end
        end
    end

endmodule
