// Domain clock proof harness

`include "atw_defs.vh"

module atw_clk_dom_fv (
    input wire clk,
    input wire rst_n,

    input wire                       reg_select,
    input wire                       reg_write,
    input wire [                5:0] reg_offset,
    input wire [`ATW_REG_DATA_W-1:0] reg_wdata,
    input wire                       snapshot,

    input wire                    cmd_valid,
    input wire [`ATW_CLKOP_W-1:0] cmd_op,
    input wire [ `ATW_TIME_W-1:0] cmd_value
);

    localparam TW = `ATW_TIME_W;
    localparam EW = `ATW_EPOCH_W;
    localparam [29:0] NS_PER_SEC = `ATW_NS_PER_SEC;

    wire [`ATW_REG_DATA_W-1:0] reg_rdata;
    wire [             TW-1:0] time_value;
    wire [             EW-1:0] step_epoch;
    wire                       stepped;

    // One domain clock with the shared step and slew unit, which then has
    // two slots
    wire                       slot;
    wire                       in_flight;
    wire                       request_valid;
    wire                       request_load;
    wire [             TW-1:0] request_value;
    wire                       land_valid;
    wire [             TW-1:0] land_time;
    wire                       slew_valid;
    wire [               37:0] slew_step;
    wire [               63:0] slew_left;
    wire                       touch;
    wire [               37:0] inc_value;
    wire [    `ATW_INC_W-1:0] base_value;
    wire [               31:0] rate_value;
    wire [               63:0] left_value;

    atw_clk_dom dut (
        .clk          (clk),
        .rst_n        (rst_n),
        .reg_select   (reg_select),
        .reg_write    (reg_write),
        .reg_offset   (reg_offset),
        .reg_wdata    (reg_wdata),
        .reg_rdata    (reg_rdata),
        .snapshot     (snapshot),
        .cmd_valid    (cmd_valid),
        .cmd_op       (cmd_op),
        .cmd_value    (cmd_value),
        .slot         (slot),
        .in_flight    (in_flight),
        .request_valid(request_valid),
        .request_load (request_load),
        .request_value(request_value),
        .land_valid   (land_valid),
        .land_time    (land_time),
        .slew_valid   (slew_valid),
        .slew_step    (slew_step),
        .slew_left    (slew_left),
        .touch        (touch),
        .inc_value    (inc_value),
        .base_value   (base_value),
        .rate_value   (rate_value),
        .left_value   (left_value),
        .time_value   (time_value),
        .step_epoch   (step_epoch),
        .stepped      (stepped)
    );

    atw_clk_adj #(
        .NUM_DOMAINS(1)
    ) adj (
        .clk          (clk),
        .rst_n        (rst_n),
        .dom_time     (time_value),
        .dom_inc      (inc_value),
        .dom_base     (base_value),
        .dom_rate     (rate_value),
        .dom_left     (left_value),
        .dom_touch    (touch),
        .request_valid(request_valid),
        .request_load (request_load),
        .request_value(request_value),
        .slot         (slot),
        .in_flight    (in_flight),
        .land_valid   (land_valid),
        .land_time    (land_time),
        .slew_valid   (slew_valid),
        .slew_step    (slew_step),
        .slew_left    (slew_left)
    );

    // Start in reset
    reg started_reg = 1'b0;
    reg past_valid_reg = 1'b0;

    always @(posedge clk) begin
        started_reg    <= 1'b1;
        past_valid_reg <= started_reg && rst_n;
    end

    always @(*) begin
        if (!started_reg) begin
            assume (!rst_n);
        end
    end

    // Keep the previous time and epoch, and INC + ADJ + the held slew step
    reg [TW-1:0] time_past_reg;
    reg [EW-1:0] epoch_past_reg;
    reg [  37:0] inc_past_reg;

    wire [36:0] base = {dut.base_ns_reg, dut.base_frac_reg};
    wire [37:0] inc_expected = {1'b0, base} + {{6{dut.adj_reg[31]}}, dut.adj_reg} + dut.slew_step_reg;

    always @(posedge clk) begin
        time_past_reg  <= time_value;
        epoch_past_reg <= step_epoch;
        inc_past_reg   <= inc_expected;
    end

    // Step chosen at a visit against the rate and INC read for it
    wire signed [63:0] step_wide = {{26{adj.step_chosen[37]}}, adj.step_chosen};
    wire        [63:0] rate_forward = {32'd0, adj.read_rate_reg};
    wire        [63:0] half_base = {28'd0, adj.read_half_reg};
    wire        [63:0] rate_back = (half_base < rate_forward) ? half_base : rate_forward;
    wire signed [63:0] held_wide = {{26{dut.slew_step_reg[37]}}, dut.slew_step_reg};

    wire stepped_now = (step_epoch != epoch_past_reg);
    wire seconds_wrap = (time_past_reg[`ATW_TIME_SEC] == {`ATW_SEC_W{1'b1}})
                     && (time_value[`ATW_TIME_SEC] == {`ATW_SEC_W{1'b0}});

    // Check the range, the monotonic run and the slew limits
    always @(*) begin
        if (started_reg && rst_n) begin
            assert (time_value[`ATW_TIME_NS] < NS_PER_SEC);
        end
        if (past_valid_reg && rst_n) begin
            assert (stepped_now || (time_value > time_past_reg) || seconds_wrap);
            assert (stepped_now == stepped);
        end
    end

    // Increments below 2 ns are left out, because the frequency adjust and
    // a full backward slew could then exceed the increment
    always @(*) begin
        if (reg_select && reg_write && (reg_offset == 6'h10)) begin
            assume (reg_wdata[4:0] >= 5'd2);
        end
    end

    // The increment is INC + ADJ + the held step of the cycle before, and a
    // visit chooses a step inside the limits and splits the amount exactly
    always @(*) begin
        if (past_valid_reg && rst_n) begin
            assert (dut.inc_reg == inc_past_reg);
        end
        if (started_reg && rst_n && adj.read_valid_reg) begin
            assert (step_wide <= $signed(rate_forward));
            assert (-step_wide <= $signed(rate_back));
            assert (adj.left_chosen == adj.read_left_reg - (step_wide <<< 1));
        end
    end

    // Tie the pipeline to the time it produces, so the checks are inductive
    always @(*) begin
        if (started_reg) begin
            assert (dut.base_ns_reg >= 5'd2);
            assert (adj.target_reg[`ATW_TIME_NS] < NS_PER_SEC);
            assert ({1'b0, adj.first_valid_reg} + adj.second_valid_reg + adj.third_valid_reg <= 2'd1);
            assert (!(dut.waiting_reg && in_flight));
            assert ((held_wide < 64'sd4294967296) && (held_wide > -64'sd4294967296));
            assert (!dut.slew_left_reg[0] && (!adj.read_valid_reg || !adj.read_left_reg[0]));
            assert (!adj.first_valid_reg || (adj.first_dom_reg == 1'b0));
            assert (!adj.second_valid_reg || (adj.second_dom_reg == 1'b0));
            assert (!adj.third_valid_reg || (adj.third_dom_reg == 1'b0));
            if (rst_n) begin
                assert (dut.inc_reg > 38'h00_8000_0000);
            end
            if (past_valid_reg) begin
                assert (stepped_now == dut.stepped_reg);
            end
        end
    end

endmodule
