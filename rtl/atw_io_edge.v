// Atwater-PTP timing I/O edge-time datapath

`include "atw_defs.vh"

module atw_io_edge #(
    parameter NUM_GEN     = 8,
    parameter NUM_OUT     = 4,
    parameter NUM_DOMAINS = 4
) (
    input wire clk,
    input wire rst_n,

    // Domain clocks
    input wire [NUM_DOMAINS*`ATW_TIME_W-1:0] dom_time,

    // Generator state
    input wire [                       NUM_GEN-1:0] gen_need,
    input wire [                       NUM_GEN-1:0] gen_stop,
    input wire [NUM_GEN*(`ATW_SEC_W+`ATW_NS_W)-1:0] gen_head_time,
    input wire [                       NUM_GEN-1:0] gen_head_rise,
    input wire [                    NUM_GEN*34-1:0] gen_period,
    input wire [             NUM_GEN*`ATW_NS_W-1:0] gen_width,
    input wire [                     NUM_GEN*2-1:0] gen_dom,

    // Alignment engine
    input  wire                            eng_request,
    input  wire [     $clog2(NUM_GEN)-1:0] eng_gen,
    input  wire [`ATW_SEC_W+`ATW_NS_W-1:0] eng_time,
    input  wire                            eng_add_width,
    input  wire [                    35:0] eng_gap,
    output wire                            eng_taken,

    // Sums
    output wire                            result_valid,
    output wire                            result_engine,
    output wire [     $clog2(NUM_GEN)-1:0] result_gen,
    output wire [`ATW_SEC_W+`ATW_NS_W-1:0] result_time,
    output wire                            result_close,

    // Head edges found less than 270 ns ahead
    output wire [NUM_GEN-1:0] near_valid
);

    localparam NGEN = NUM_GEN;
    localparam GW = $clog2(NGEN);
    localparam SLOTW = $clog2(NGEN + 1);
    localparam SECW = `ATW_SEC_W;
    localparam NSW = `ATW_NS_W;
    localparam EDGE_W = SECW + NSW;
    localparam TW = `ATW_TIME_W;

    // A head edge is near below T + 270 ns, and a sum is close below 243 ns
    localparam [NSW:0] NEAR_NS = 31'd270;
    localparam [36:0] CLOSE_NS = 37'd243;
    localparam [NSW:0] ONE_SECOND_NS = 31'd1000000000;

    // A sum is below 10^9 + 2^34 + 2^13, so five quotient bits suffice
    localparam SUMW = 35;
    localparam [SUMW-1:0] SECONDS_16 = 35'd16000000000;
    localparam [SUMW-1:0] SECONDS_8 = 35'd8000000000;
    localparam [SUMW-1:0] SECONDS_4 = 35'd4000000000;
    localparam [SUMW-1:0] SECONDS_2 = 35'd2000000000;
    localparam [SUMW-1:0] SECONDS_1 = 35'd1000000000;

    // Slot NGEN belongs to the alignment engine
    localparam [SLOTW-1:0] ENGINE_SLOT = NGEN[SLOTW-1:0];

    // Take one remainder step of the division by 10^9
    function [SUMW:0] divide_step;
        input [SUMW-1:0] rest;
        input [SUMW-1:0] divisor;
        begin
            if (rest >= divisor) begin
                divide_step = {1'b1, rest - divisor};
            end else begin
                divide_step = {1'b0, rest};
            end
        end
    endfunction

    reg  [ SLOTW-1:0] slot_reg;

    // Select the operands of the slot
    wire              engine_slot = (slot_reg == ENGINE_SLOT);
    wire [    GW-1:0] index = engine_slot ? eng_gen : slot_reg[GW-1:0];
    wire              index_out = ({{(32 - GW) {1'b0}}, index} < NUM_OUT);
    wire [EDGE_W-1:0] head_sel = gen_head_time[index*EDGE_W+:EDGE_W];
    wire [      33:0] period_sel = gen_period[index*34+:34];
    wire [   NSW-1:0] width_sel = gen_width[index*NSW+:NSW];
    wire              visit_issue = !engine_slot && gen_need[index] && !gen_stop[index];
    wire              engine_issue = engine_slot && eng_request;
    wire [EDGE_W-1:0] base_time = engine_slot ? eng_time : head_sel;

    // A pulse adds its width after a rise and the rest of the period after a fall
    reg  [      35:0] add_value;
    reg  [   NSW-1:0] sub_value;
    always @(*) begin
        sub_value = {NSW{1'b0}};
        if (engine_slot) begin
            add_value = eng_add_width ? {6'd0, width_sel} : eng_gap;
        end else if (index_out && gen_head_rise[index]) begin
            add_value = {6'd0, width_sel};
        end else begin
            add_value = {2'd0, period_sel};
            if (index_out) begin
                sub_value = width_sel;
            end
        end
    end

    // Clamp a width beyond the period to no advance, which the generator
    // finds late. The sum of a proper setting is below 2^35.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [37:0] sum_signed = {8'd0, base_time[NSW-1:0]} + {2'd0, add_value} - {8'd0, sub_value};
    /* verilator lint_on UNUSEDSIGNAL */
    wire [SUMW-1:0] sum_first = sum_signed[37] ? {SUMW{1'b0}} : sum_signed[SUMW-1:0];
    wire close_first = ({1'b0, add_value} < CLOSE_NS + {7'd0, sub_value});

    // Pipeline
    reg first_valid_reg;
    reg first_engine_reg;
    reg first_close_reg;
    reg [GW-1:0] first_gen_reg;
    reg [SECW-1:0] first_sec_reg;
    reg [SUMW-1:0] first_sum_reg;
    reg second_valid_reg;
    reg second_engine_reg;
    reg second_close_reg;
    reg [GW-1:0] second_gen_reg;
    reg [SECW-1:0] second_sec_reg;
    reg [SUMW-1:0] second_rest_reg;
    reg [1:0] second_quot_reg;
    reg third_valid_reg;
    reg third_engine_reg;
    reg third_close_reg;
    reg [GW-1:0] third_gen_reg;
    reg [SECW-1:0] third_sec_reg;
    reg [SUMW-1:0] third_rest_reg;
    reg [3:0] third_quot_reg;
    reg result_valid_reg;
    reg result_engine_reg;
    reg result_close_reg;
    reg [GW-1:0] result_gen_reg;
    reg [SECW-1:0] result_sec_reg;
    reg [NSW-1:0] result_ns_reg;

    // Divide by 16 and 8 seconds, then by 4 and 2, then by 1
    wire [SUMW:0] step_16 = divide_step(first_sum_reg, SECONDS_16);
    wire [SUMW:0] step_8 = divide_step(step_16[SUMW-1:0], SECONDS_8);
    wire [SUMW:0] step_4 = divide_step(second_rest_reg, SECONDS_4);
    wire [SUMW:0] step_2 = divide_step(step_4[SUMW-1:0], SECONDS_2);
    wire [SUMW:0] step_1 = divide_step(third_rest_reg, SECONDS_1);
    wire [4:0] quotient = {third_quot_reg, step_1[SUMW]};

    // Drop a generator's sum once it stops, the engine checks its own
    wire first_keep = first_valid_reg && (first_engine_reg || !gen_stop[first_gen_reg]);
    wire second_keep = second_valid_reg && (second_engine_reg || !gen_stop[second_gen_reg]);
    wire third_keep = third_valid_reg && (third_engine_reg || !gen_stop[third_gen_reg]);

    always @(posedge clk) begin
        if (!rst_n) begin
            slot_reg          <= {SLOTW{1'b0}};
            first_valid_reg   <= 1'b0;
            second_valid_reg  <= 1'b0;
            third_valid_reg   <= 1'b0;
            result_valid_reg  <= 1'b0;
            first_engine_reg  <= 1'b0;
            second_engine_reg <= 1'b0;
            third_engine_reg  <= 1'b0;
            result_engine_reg <= 1'b0;
        end else begin
            slot_reg          <= engine_slot ? {SLOTW{1'b0}} : slot_reg + 1'b1;
            first_valid_reg   <= visit_issue || engine_issue;
            first_engine_reg  <= engine_issue;
            second_valid_reg  <= first_keep;
            second_engine_reg <= first_engine_reg;
            third_valid_reg   <= second_keep;
            third_engine_reg  <= second_engine_reg;
            result_valid_reg  <= third_keep;
            result_engine_reg <= third_engine_reg;
        end
    end

    always @(posedge clk) begin
        first_gen_reg    <= index;
        first_close_reg  <= close_first;
        second_close_reg <= first_close_reg;
        third_close_reg  <= second_close_reg;
        result_close_reg <= third_close_reg;
        first_sec_reg    <= base_time[EDGE_W-1:NSW];
        first_sum_reg    <= sum_first;
        second_gen_reg   <= first_gen_reg;
        second_sec_reg   <= first_sec_reg;
        second_rest_reg  <= step_8[SUMW-1:0];
        second_quot_reg  <= {step_16[SUMW], step_8[SUMW]};
        third_gen_reg    <= second_gen_reg;
        third_sec_reg    <= second_sec_reg;
        third_rest_reg   <= step_2[SUMW-1:0];
        third_quot_reg   <= {second_quot_reg, step_4[SUMW], step_2[SUMW]};
        result_gen_reg   <= third_gen_reg;
        result_sec_reg   <= third_sec_reg + {{(SECW - 5) {1'b0}}, quotient};
        result_ns_reg    <= step_1[NSW-1:0];
    end

    assign eng_taken     = engine_issue;
    assign result_valid  = result_valid_reg;
    assign result_engine = result_engine_reg;
    assign result_gen    = result_gen_reg;
    assign result_time   = {result_sec_reg, result_ns_reg};
    assign result_close  = result_close_reg;

    // Check the head edge of the slot's generator against its domain time:
    // form T + 270 ns in the slot and compare in the next cycle
    wire [       1:0] dom_sel = gen_dom[index*2+:2];
    wire [EDGE_W-1:0] time_sel = dom_time[dom_sel*TW+`ATW_FRAC_W+:EDGE_W];
    wire [     NSW:0] bound_ns = {1'b0, time_sel[NSW-1:0]} + NEAR_NS;
    wire              bound_wrap = (bound_ns >= ONE_SECOND_NS);
    wire [   NSW-1:0] bound_ns_wrapped = bound_ns[NSW-1:0] - ONE_SECOND_NS[NSW-1:0];
    wire [  SECW-1:0] bound_sec_next = time_sel[EDGE_W-1:NSW] + {{(SECW - 1) {1'b0}}, 1'b1};
    reg               bound_valid_reg;
    reg  [    GW-1:0] bound_gen_reg;
    reg  [EDGE_W-1:0] bound_head_reg;
    reg  [EDGE_W-1:0] bound_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            bound_valid_reg <= 1'b0;
        end else begin
            bound_valid_reg <= !engine_slot;
        end
    end

    always @(posedge clk) begin
        bound_gen_reg <= index;
        bound_head_reg <= head_sel;
        bound_reg      <= bound_wrap ? {bound_sec_next, bound_ns_wrapped} :
                                       {time_sel[EDGE_W-1:NSW], bound_ns[NSW-1:0]};
    end

    wire near_hit = bound_valid_reg && (bound_head_reg < bound_reg);

    genvar g;
    generate
        for (g = 0; g < NGEN; g = g + 1) begin : g_near
            assign near_valid[g] = near_hit && (bound_gen_reg == g);
        end
    endgenerate

endmodule
