// Shared multiplier and divider

`include "atw_defs.vh"

module atw_arith #(
    parameter NUM_MUL = 7,
    parameter NUM_DIV = 2
) (
    input wire clk,
    input wire rst_n,

    input  wire [                 NUM_MUL-1:0] mul_req_valid,
    output wire [                 NUM_MUL-1:0] mul_req_ready,
    input  wire [    NUM_MUL*`ATW_MUL_A_W-1:0] mul_req_a,
    input  wire [    NUM_MUL*`ATW_MUL_B_W-1:0] mul_req_b,
    input  wire [NUM_MUL*`ATW_ARITH_TAG_W-1:0] mul_req_tag,
    output wire [                 NUM_MUL-1:0] mul_rsp_valid,
    output wire [            `ATW_MUL_P_W-1:0] mul_rsp_product,
    output wire [        `ATW_ARITH_TAG_W-1:0] mul_rsp_tag,

    input  wire [                 NUM_DIV-1:0] div_req_valid,
    output wire [                 NUM_DIV-1:0] div_req_ready,
    input  wire [    NUM_DIV*`ATW_DIV_N_W-1:0] div_req_num,
    input  wire [    NUM_DIV*`ATW_DIV_D_W-1:0] div_req_den,
    input  wire [NUM_DIV*`ATW_ARITH_TAG_W-1:0] div_req_tag,
    output wire [                 NUM_DIV-1:0] div_rsp_valid,
    output wire [            `ATW_DIV_Q_W-1:0] div_rsp_quot,
    output wire [            `ATW_DIV_D_W-1:0] div_rsp_rem,
    output wire                                div_rsp_ovf,
    output wire [        `ATW_ARITH_TAG_W-1:0] div_rsp_tag
);

    localparam AW = `ATW_MUL_A_W;
    localparam BW = `ATW_MUL_B_W;
    localparam PW = `ATW_MUL_P_W;
    localparam NW = `ATW_DIV_N_W;
    localparam DDW = `ATW_DIV_D_W;
    localparam QW = `ATW_DIV_Q_W;
    localparam TAGW = `ATW_ARITH_TAG_W;
    localparam MIW = (NUM_MUL > 1) ? $clog2(NUM_MUL) : 1;
    localparam DIW = (NUM_DIV > 1) ? $clog2(NUM_DIV) : 1;

    // Hold off every client in reset. The reset input gates the grants
    // directly, so a request raised in the first cycle after reset is
    // served like any other.
    wire               active = rst_n;

    // Multiplier

    wire [NUM_MUL-1:0] mul_grant;
    wire [    MIW-1:0] mul_grant_index;
    wire               mul_grant_valid;
    wire               mul_accept = mul_grant_valid && active;

    atw_rr_arb #(
        .N(NUM_MUL)
    ) u_mul_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (mul_req_valid),
        .advance    (mul_accept),
        .grant      (mul_grant),
        .grant_index(mul_grant_index),
        .grant_valid(mul_grant_valid)
    );

    assign mul_req_ready = active ? mul_grant : {NUM_MUL{1'b0}};

    // Stage 1 operands
    reg  [NUM_MUL-1:0] mul1_client_reg;
    reg  [   TAGW-1:0] mul1_tag_reg;
    reg  [     AW-1:0] mul1_a_reg;
    reg  [     BW-1:0] mul1_b_reg;

    // Stage 2 partial products and sign correction
    reg  [NUM_MUL-1:0] mul2_client_reg;
    reg  [   TAGW-1:0] mul2_tag_reg;
    reg  [       31:0] pp00_reg;
    reg  [       31:0] pp01_reg;
    reg  [       31:0] pp10_reg;
    reg  [       31:0] pp11_reg;
    reg  [       31:0] pp20_reg;
    reg  [       31:0] pp21_reg;
    reg  [     PW-1:0] correction_reg;

    // Stage 3 partial sums
    reg  [NUM_MUL-1:0] mul3_client_reg;
    reg  [   TAGW-1:0] mul3_tag_reg;
    reg  [     PW-1:0] low_sum_reg;
    reg  [     PW-1:0] high_sum_reg;

    // Stage 4 product
    reg  [NUM_MUL-1:0] mul4_client_reg;
    reg  [   TAGW-1:0] mul4_tag_reg;
    reg  [     PW-1:0] product_reg;

    // Multiply the operands as unsigned and subtract the sign terms, which
    // gives the two's complement product modulo 2^80.
    wire [     PW-1:0] a_sign_term = mul1_a_reg[AW-1] ? {mul1_b_reg, {AW{1'b0}}} : {PW{1'b0}};
    wire [     PW-1:0] b_sign_term = mul1_b_reg[BW-1] ? {mul1_a_reg, {BW{1'b0}}} : {PW{1'b0}};

    always @(posedge clk) begin
        if (!rst_n) begin
            mul1_client_reg <= {NUM_MUL{1'b0}};
            mul2_client_reg <= {NUM_MUL{1'b0}};
            mul3_client_reg <= {NUM_MUL{1'b0}};
            mul4_client_reg <= {NUM_MUL{1'b0}};
        end else begin
            mul1_client_reg <= mul_accept ? mul_grant : {NUM_MUL{1'b0}};
            mul2_client_reg <= mul1_client_reg;
            mul3_client_reg <= mul2_client_reg;
            mul4_client_reg <= mul3_client_reg;
        end
    end

    always @(posedge clk) begin
        // Capture the granted operands
        mul1_tag_reg <= mul_req_tag[mul_grant_index*TAGW+:TAGW];
        mul1_a_reg <= mul_req_a[mul_grant_index*AW+:AW];
        mul1_b_reg <= mul_req_b[mul_grant_index*BW+:BW];

        // Form partial products
        mul2_tag_reg <= mul1_tag_reg;
        pp00_reg <= mul1_a_reg[15:0] * mul1_b_reg[15:0];
        pp01_reg <= mul1_a_reg[15:0] * mul1_b_reg[31:16];
        pp10_reg <= mul1_a_reg[31:16] * mul1_b_reg[15:0];
        pp11_reg <= mul1_a_reg[31:16] * mul1_b_reg[31:16];
        pp20_reg <= mul1_a_reg[47:32] * mul1_b_reg[15:0];
        pp21_reg <= mul1_a_reg[47:32] * mul1_b_reg[31:16];
        correction_reg <= a_sign_term + b_sign_term;

        // Add by weight
        mul3_tag_reg <= mul2_tag_reg;
        low_sum_reg <= {48'd0, pp00_reg}
                     + {32'd0, pp01_reg, 16'd0}
                     + {32'd0, pp10_reg, 16'd0}
                     - correction_reg;
        high_sum_reg <= {16'd0, pp11_reg, 32'd0} + {16'd0, pp20_reg, 32'd0} + {pp21_reg, 48'd0};

        // Sum the halves
        mul4_tag_reg <= mul3_tag_reg;
        product_reg <= low_sum_reg + high_sum_reg;
    end

    assign mul_rsp_valid   = mul4_client_reg;
    assign mul_rsp_product = product_reg;
    assign mul_rsp_tag     = mul4_tag_reg;

    // Divider

    localparam [1:0] DIV_IDLE = 2'd0;
    localparam [1:0] DIV_PREP = 2'd1;
    localparam [1:0] DIV_ITER = 2'd2;
    localparam [1:0] DIV_FIX = 2'd3;

    wire [NUM_DIV-1:0] div_grant;
    wire [    DIW-1:0] div_grant_index;
    wire               div_grant_valid;

    reg  [        1:0] div_state_reg;
    reg  [        1:0] div_state_next;
    reg  [        5:0] div_count_reg;
    reg  [NUM_DIV-1:0] div_client_reg;
    reg  [   TAGW-1:0] div_tag_reg;
    reg  [     NW-1:0] div_num_reg;
    reg  [    DDW-1:0] div_den_reg;
    reg                div_negative_reg;
    reg                div_early_ovf_reg;
    reg  [    DDW-1:0] div_rem_reg;
    reg  [     QW-1:0] div_quot_reg;
    reg  [NUM_DIV-1:0] div_rsp_valid_reg;
    reg  [     QW-1:0] div_rsp_quot_reg;
    reg  [    DDW-1:0] div_rsp_rem_reg;
    reg                div_rsp_ovf_reg;
    reg  [   TAGW-1:0] div_rsp_tag_reg;

    wire               div_idle = (div_state_reg == DIV_IDLE);
    wire               div_accept = div_grant_valid && div_idle && active;

    atw_rr_arb #(
        .N(NUM_DIV)
    ) u_div_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (div_req_valid),
        .advance    (div_accept),
        .grant      (div_grant),
        .grant_index(div_grant_index),
        .grant_valid(div_grant_valid)
    );

    assign div_req_ready = (div_idle && active) ? div_grant : {NUM_DIV{1'b0}};

    // Magnitude of the dividend
    wire [NW-1:0] num_magnitude = div_num_reg[NW-1] ? (~div_num_reg + 1'b1) : div_num_reg;
    wire [NW-DDW-1:0] num_high = num_magnitude[NW-1:DDW];

    // One restoring step per cycle
    wire [DDW:0] trial = {div_rem_reg, div_quot_reg[QW-1]} - {1'b0, div_den_reg};

    // Floor correction of a negative dividend
    wire rem_zero = (div_rem_reg == {DDW{1'b0}});
    wire [QW:0]   quot_floor = div_negative_reg ? (rem_zero ? ~{1'b0, div_quot_reg} + 1'b1
                                                            : ~{1'b0, div_quot_reg})
                                                : {1'b0, div_quot_reg};
    wire [DDW-1:0] rem_floor = (div_negative_reg && !rem_zero) ? (div_den_reg - div_rem_reg) : div_rem_reg;
    wire quot_fits = (quot_floor[QW] == quot_floor[QW-1]);

    always @(*) begin
        div_state_next = div_state_reg;
        case (div_state_reg)
            DIV_IDLE: begin
                if (div_accept) begin
                    div_state_next = DIV_PREP;
                end
            end
            DIV_PREP: begin
                div_state_next = DIV_ITER;
            end
            DIV_ITER: begin
                if (div_count_reg == QW - 1) begin
                    div_state_next = DIV_FIX;
                end
            end
            default: begin
                div_state_next = DIV_IDLE;
            end
        endcase
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            div_state_reg     <= DIV_IDLE;
            div_count_reg     <= 6'd0;
            div_client_reg    <= {NUM_DIV{1'b0}};
            div_rsp_valid_reg <= {NUM_DIV{1'b0}};
        end else begin
            div_state_reg     <= div_state_next;
            div_rsp_valid_reg <= {NUM_DIV{1'b0}};
            if (div_accept) begin
                div_client_reg <= div_grant;
            end
            if (div_state_reg == DIV_ITER) begin
                div_count_reg <= div_count_reg + 1'b1;
            end else begin
                div_count_reg <= 6'd0;
            end
            if (div_state_reg == DIV_FIX) begin
                div_rsp_valid_reg <= div_client_reg;
            end
        end
    end

    always @(posedge clk) begin
        // Capture the granted request
        if (div_accept) begin
            div_tag_reg <= div_req_tag[div_grant_index*TAGW+:TAGW];
            div_num_reg <= div_req_num[div_grant_index*NW+:NW];
            div_den_reg <= div_req_den[div_grant_index*DDW+:DDW];
        end

        // Start from the high part, which must be below the divisor
        if (div_state_reg == DIV_PREP) begin
            div_negative_reg <= div_num_reg[NW-1];
            div_early_ovf_reg <= (div_den_reg == {DDW{1'b0}}) || ({16'd0, num_high} >= div_den_reg);
            div_rem_reg <= {16'd0, num_high};
            div_quot_reg <= num_magnitude[QW-1:0];
        end

        // Shift in one quotient bit
        if (div_state_reg == DIV_ITER) begin
            if (!trial[DDW]) begin
                div_rem_reg <= trial[DDW-1:0];
            end else begin
                div_rem_reg <= {div_rem_reg[DDW-2:0], div_quot_reg[QW-1]};
            end
            div_quot_reg <= {div_quot_reg[QW-2:0], !trial[DDW]};
        end

        // Apply the floor and check the range
        if (div_state_reg == DIV_FIX) begin
            div_rsp_tag_reg  <= div_tag_reg;
            div_rsp_quot_reg <= quot_floor[QW-1:0];
            div_rsp_rem_reg  <= rem_floor;
            div_rsp_ovf_reg  <= div_early_ovf_reg || !quot_fits;
        end
    end

    assign div_rsp_valid = div_rsp_valid_reg;
    assign div_rsp_quot  = div_rsp_quot_reg;
    assign div_rsp_rem   = div_rsp_rem_reg;
    assign div_rsp_ovf   = div_rsp_ovf_reg;
    assign div_rsp_tag   = div_rsp_tag_reg;

endmodule
