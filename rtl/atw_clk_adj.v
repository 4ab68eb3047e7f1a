// Domain clock step and slew unit

`include "atw_defs.vh"

module atw_clk_adj #(
    parameter NUM_DOMAINS = 4
) (
    input wire clk,
    input wire rst_n,

    // Domain clock state
    input wire [NUM_DOMAINS*`ATW_TIME_W-1:0] dom_time,
    input wire [         NUM_DOMAINS*38-1:0] dom_inc,
    input wire [ NUM_DOMAINS*`ATW_INC_W-1:0] dom_base,
    input wire [         NUM_DOMAINS*32-1:0] dom_rate,
    input wire [         NUM_DOMAINS*64-1:0] dom_left,
    input wire [            NUM_DOMAINS-1:0] dom_touch,

    // Time commands waiting for their slot
    input wire [            NUM_DOMAINS-1:0] request_valid,
    input wire [            NUM_DOMAINS-1:0] request_load,
    input wire [NUM_DOMAINS*`ATW_TIME_W-1:0] request_value,

    output wire [NUM_DOMAINS-1:0] slot,
    output wire [NUM_DOMAINS-1:0] in_flight,
    output wire [NUM_DOMAINS-1:0] land_valid,
    output wire [`ATW_TIME_W-1:0] land_time,
    output wire [NUM_DOMAINS-1:0] slew_valid,
    output wire [           37:0] slew_step,
    output wire [           63:0] slew_left
);

    localparam ND = NUM_DOMAINS;
    localparam TW = `ATW_TIME_W;
    localparam SW = `ATW_SEC_W;
    localparam NW = `ATW_NS_W;
    localparam FW = `ATW_FRAC_W;
    localparam BW = `ATW_INC_W;
    localparam DOMW = (ND > 1) ? $clog2(ND) : 1;

    // Effective increment {ns[5:0], frac} and its sum over three cycles {ns[7:0], frac}
    localparam EIW = 38;
    localparam AIW = 40;

    // Two or four slots, so a slew splits exactly over a visit
    localparam SLOT_SHIFT = (ND > 2) ? 2 : 1;

    localparam [NW:0] NS_PER_SEC = 31'd1000000000;

    // Advance a clock value by less than one second
    function [TW-1:0] clock_add;
        input [TW-1:0] value;
        input [AIW-1:0] increment;
        reg [  FW:0] frac_sum;
        reg [NW+1:0] ns_base;
        reg [NW-1:0] ns_plain;
        reg [NW-1:0] ns_plain_carry;
        reg [NW+1:0] ns_wrapped;
        reg [NW+1:0] ns_wrapped_carry;
        reg [NW-1:0] ns_stay;
        reg [NW+1:0] ns_wrap;
        begin
            // Form all four nanosecond sums beside the fraction add, so the
            // fraction carry and the wrap only select
            frac_sum = {1'b0, value[`ATW_TIME_FRAC]} + {1'b0, increment[FW-1:0]};
            ns_base = {2'b00, value[`ATW_TIME_NS]} + {{(NW+2-(AIW-FW)){1'b0}}, increment[AIW-1:FW]};
            ns_plain = ns_base[NW-1:0];
            ns_plain_carry = ns_base[NW-1:0] + 1'b1;
            ns_wrapped = ns_base - {1'b0, NS_PER_SEC};
            ns_wrapped_carry = ns_base - {1'b0, NS_PER_SEC} + 1'b1;
            ns_stay = frac_sum[FW] ? ns_plain_carry : ns_plain;
            ns_wrap = frac_sum[FW] ? ns_wrapped_carry : ns_wrapped;
            if (!ns_wrap[NW+1]) begin
                clock_add = {value[`ATW_TIME_SEC] + 1'b1, ns_wrap[NW-1:0], frac_sum[FW-1:0]};
            end else begin
                clock_add = {value[`ATW_TIME_SEC], ns_stay, frac_sum[FW-1:0]};
            end
        end
    endfunction

    reg [SLOT_SHIFT-1:0] slot_reg;
    wire [DOMW-1:0] slot_dom = slot_reg[DOMW-1:0];
    wire slot_live = ({{(32 - SLOT_SHIFT) {1'b0}}, slot_reg} < ND);

    // Step pipeline
    reg first_valid_reg;
    reg [DOMW-1:0] first_dom_reg;
    reg first_load_reg;
    reg [TW-1:0] operand_reg;
    reg second_valid_reg;
    reg [DOMW-1:0] second_dom_reg;
    reg [SW-1:0] sum_sec_reg;
    reg [NW:0] sum_ns_reg;
    reg [FW:0] sum_frac_reg;
    reg [EIW-1:0] spent_first_reg;
    reg [AIW-1:0] spent_second_reg;
    reg third_valid_reg;
    reg [DOMW-1:0] third_dom_reg;
    reg [TW-1:0] target_reg;

    // Start the waiting command of the slot's domain
    wire start = slot_live && request_valid[slot_dom];

    // Add the operand limbs to the clock in the cycle after the start
    wire [TW-1:0] first_time = dom_time[first_dom_reg*TW+:TW];
    wire [SW-1:0] base_sec = first_load_reg ? {SW{1'b0}} : first_time[`ATW_TIME_SEC];
    wire [NW-1:0] base_ns = first_load_reg ? {NW{1'b0}} : first_time[`ATW_TIME_NS];
    wire [FW-1:0] base_frac = first_load_reg ? {FW{1'b0}} : first_time[`ATW_TIME_FRAC];

    // Carry into nanoseconds and wrap the seconds, every case side by side
    wire [NW+1:0] sum_ns_base = {1'b0, sum_ns_reg};
    wire [NW+1:0] sum_ns_once = sum_frac_reg[FW] ? sum_ns_base - {1'b0, NS_PER_SEC} + 1'b1 :
                                                   sum_ns_base - {1'b0, NS_PER_SEC};
    wire [NW+1:0] sum_ns_twice = sum_frac_reg[FW] ? sum_ns_base - {NS_PER_SEC, 1'b0} + 1'b1 :
                                                    sum_ns_base - {NS_PER_SEC, 1'b0};
    wire [NW-1:0] sum_ns_stay = sum_frac_reg[FW] ? sum_ns_reg[NW-1:0] + 1'b1 : sum_ns_reg[NW-1:0];

    // Count the increments the domain spends while the step is in flight
    wire [EIW-1:0] first_inc = dom_inc[first_dom_reg*EIW+:EIW];
    wire [EIW-1:0] second_inc = dom_inc[second_dom_reg*EIW+:EIW];
    wire [EIW-1:0] third_inc = dom_inc[third_dom_reg*EIW+:EIW];
    wire [AIW-1:0] spent_third = spent_second_reg + {{(AIW - EIW) {1'b0}}, third_inc};

    always @(posedge clk) begin
        if (!rst_n) begin
            slot_reg         <= {SLOT_SHIFT{1'b0}};
            first_valid_reg  <= 1'b0;
            second_valid_reg <= 1'b0;
            third_valid_reg  <= 1'b0;
        end else begin
            slot_reg         <= slot_reg + 1'b1;
            first_valid_reg  <= start;
            second_valid_reg <= first_valid_reg;
            third_valid_reg  <= second_valid_reg;
        end
    end

    always @(posedge clk) begin
        first_dom_reg <= slot_dom;
        first_load_reg <= request_load[slot_dom];
        operand_reg <= request_value[slot_dom*TW+:TW];
        second_dom_reg <= first_dom_reg;
        sum_frac_reg <= {1'b0, base_frac} + {1'b0, operand_reg[`ATW_TIME_FRAC]};
        sum_ns_reg <= {1'b0, base_ns} + {1'b0, operand_reg[`ATW_TIME_NS]};
        sum_sec_reg <= base_sec + operand_reg[`ATW_TIME_SEC];
        third_dom_reg <= second_dom_reg;
        spent_first_reg <= first_inc;
        spent_second_reg <= {{(AIW - EIW) {1'b0}}, spent_first_reg} +
                            {{(AIW - EIW) {1'b0}}, second_inc};
        if (!sum_ns_twice[NW+1]) begin
            target_reg <= {
                sum_sec_reg + {{(SW - 2) {1'b0}}, 2'd2}, sum_ns_twice[NW-1:0], sum_frac_reg[FW-1:0]
            };
        end else if (!sum_ns_once[NW+1]) begin
            target_reg <= {sum_sec_reg + 1'b1, sum_ns_once[NW-1:0], sum_frac_reg[FW-1:0]};
        end else begin
            target_reg <= {sum_sec_reg, sum_ns_stay, sum_frac_reg[FW-1:0]};
        end
    end

    // Slew: read the slot's domain, then choose the step it holds until its
    // next slot and take that many steps off the amount left. A
    // command that replaces or cancels the slew meanwhile drops the result.
    reg            read_valid_reg;
    reg [DOMW-1:0] read_dom_reg;
    reg [    63:0] read_left_reg;
    reg [    31:0] read_rate_reg;
    reg [    35:0] read_half_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            read_valid_reg <= 1'b0;
        end else begin
            read_valid_reg <= slot_live && !dom_touch[slot_dom];
        end
    end

    always @(posedge clk) begin
        read_dom_reg  <= slot_dom;
        read_left_reg <= dom_left[slot_dom*64+:64];
        read_rate_reg <= dom_rate[slot_dom*32+:32];
        read_half_reg <= dom_base[slot_dom*BW+1+:BW-1];
    end

    // The backward limit is the smaller of the rate and half the increment
    wire [35:0] limit_down = ({4'd0, read_rate_reg} < read_half_reg) ? {4'd0, read_rate_reg} :
                                                                         read_half_reg;
    wire [63:0] share = $signed(read_left_reg) >>> SLOT_SHIFT;
    wire share_above = $signed(share) > $signed({32'd0, read_rate_reg});
    wire share_below = $signed(share) < -$signed({28'd0, limit_down});
    wire [63:0] left_forward = read_left_reg - ({32'd0, read_rate_reg} << SLOT_SHIFT);
    wire [63:0] left_back = read_left_reg + ({28'd0, limit_down} << SLOT_SHIFT);

    reg [EIW-1:0] step_chosen;
    reg [63:0] left_chosen;
    always @(*) begin
        if (share_above) begin
            step_chosen = {6'd0, read_rate_reg};
            left_chosen = left_forward;
        end else if (share_below) begin
            step_chosen = -{2'd0, limit_down};
            left_chosen = left_back;
        end else begin
            step_chosen = share[EIW-1:0];
            left_chosen = 64'd0;
        end
    end

    genvar d;
    generate
        for (d = 0; d < ND; d = d + 1) begin : g_dom
            assign slot[d] = slot_live && (slot_dom == d);
            assign in_flight[d] = (first_valid_reg && (first_dom_reg == d)) ||
                                  (second_valid_reg && (second_dom_reg == d)) ||
                                  (third_valid_reg && (third_dom_reg == d));
            assign land_valid[d] = third_valid_reg && (third_dom_reg == d);
            assign slew_valid[d] = read_valid_reg && (read_dom_reg == d) && !dom_touch[d];
        end
    endgenerate

    // The clock takes the target and the increments it spent meanwhile
    assign land_time = clock_add(target_reg, spent_third);
    assign slew_step = step_chosen;
    assign slew_left = left_chosen;

endmodule
