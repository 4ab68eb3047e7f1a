// Arithmetic engine proof harness

`include "atw_defs.vh"

module atw_arith_fv #(
    parameter NUM_MUL   = 3,
    parameter NUM_DIV   = 2,
    parameter CHECK_MUL = 1,
    parameter CHECK_DIV = 1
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
    // requests come from reset registers, so none is raised in reset or in
    // the first cycle after it.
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
        if (!(started_reg && rst_n && out_of_reset_reg)) begin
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

endmodule
