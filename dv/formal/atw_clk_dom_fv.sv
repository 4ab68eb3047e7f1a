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

    atw_clk_dom dut (
        .clk       (clk),
        .rst_n     (rst_n),
        .reg_select(reg_select),
        .reg_write (reg_write),
        .reg_offset(reg_offset),
        .reg_wdata (reg_wdata),
        .reg_rdata (reg_rdata),
        .snapshot  (snapshot),
        .cmd_valid (cmd_valid),
        .cmd_op    (cmd_op),
        .cmd_value (cmd_value),
        .time_value(time_value),
        .step_epoch(step_epoch),
        .stepped   (stepped)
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

    // Keep the previous time and epoch, and the increment and slew rate
    // of the last three cycles
    reg [TW-1:0] time_past_reg;
    reg [EW-1:0] epoch_past_reg;
    reg [  31:0] adj_past_reg;
    reg [3*37-1:0] base_history_reg;
    reg [3*32-1:0] rate_history_reg;

    wire [36:0] base = {dut.base_ns_reg, dut.base_frac_reg};

    always @(posedge clk) begin
        time_past_reg    <= time_value;
        epoch_past_reg   <= step_epoch;
        adj_past_reg     <= dut.adj_reg;
        base_history_reg <= {base_history_reg[2*37-1:0], base};
        rate_history_reg <= {rate_history_reg[2*32-1:0], dut.slew_rate_reg};
    end

    // Slew of this cycle against the limits of the cycles that chose it,
    // the forward limit from two cycles back and the backward limit from three
    wire [36:0] base_past = base_history_reg[0+:37];
    wire [36:0] base_third = base_history_reg[2*37+:37];
    wire [31:0] rate_second = rate_history_reg[32+:32];
    wire [31:0] rate_third = rate_history_reg[2*32+:32];

    wire signed [39:0] slew = $signed({2'b00, dut.inc_reg}) - $signed({3'b000, base_past})
                            - $signed({{8{adj_past_reg[31]}}, adj_past_reg});
    wire        [39:0] rate_forward = {8'd0, rate_second};
    wire        [39:0] half_base = {4'd0, base_third[36:1]};
    wire        [39:0] rate_limit = {8'd0, rate_third};
    wire        [39:0] rate_back = (half_base < rate_limit) ? half_base : rate_limit;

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

    reg [2:0] run_reg = 3'd0;

    always @(posedge clk) begin
        run_reg <= (rst_n && started_reg) ? ((run_reg == 3'd4) ? run_reg : run_reg + 3'd1) : 3'd0;
    end

    always @(*) begin
        if (run_reg == 3'd4 && rst_n) begin
            assert (slew <= $signed(rate_forward));
            assert (-slew <= $signed(rate_back));
        end
    end

    // Tie the pipeline to the time it produces, so the checks are inductive
    always @(*) begin
        if (started_reg) begin
            assert (dut.base_ns_reg >= 5'd2);
            assert (dut.target_reg[`ATW_TIME_NS] < NS_PER_SEC);
            assert (dut.busy_reg == (dut.stage1_reg || dut.stage2_reg || dut.stage3_reg));
            assert ({2'b00, dut.stage1_reg} + dut.stage2_reg + dut.stage3_reg <= 2'd1);
            if (past_valid_reg) begin
                assert (stepped_now == dut.stepped_reg);
            end
        end
    end

endmodule
