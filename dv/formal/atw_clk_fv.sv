// LocalClock proof harness

`include "atw_defs.vh"

module atw_clk_fv #(
    parameter NUM_DOMAINS = 2
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [NUM_DOMAINS-1:0] dom_rst,

    input wire                       reg_valid,
    input wire                       reg_write,
    input wire [`ATW_REG_ADDR_W-1:0] reg_addr,
    input wire [`ATW_REG_DATA_W-1:0] reg_wdata,

    input wire                    cmd_valid,
    input wire [  `ATW_DOM_W-1:0] cmd_dom,
    input wire [`ATW_CLKOP_W-1:0] cmd_op,
    input wire [ `ATW_TIME_W-1:0] cmd_value
);

    localparam ND = NUM_DOMAINS;
    localparam TW = `ATW_TIME_W;
    localparam EW = `ATW_EPOCH_W;
    localparam [29:0] NS_PER_SEC = `ATW_NS_PER_SEC;

    wire [   `ATW_REG_DATA_W-1:0] reg_rdata;
    wire                          reg_hit;
    wire [                TW-1:0] local_time;
    wire [             ND*TW-1:0] dom_time;
    wire [             ND*EW-1:0] dom_step_epoch;
    wire [     ND*`ATW_SEC_W-1:0] tod_sec;
    wire [      ND*`ATW_NS_W-1:0] tod_ns;
    wire [ND*`ATW_TS_FRAC_W-1:0] tod_frac;
    wire [             ND*EW-1:0] tod_epoch;
    wire [        `ATW_IRQ_W-1:0] irq_event;

    atw_clk #(
        .NUM_DOMAINS(ND)
    ) dut (
        .clk           (clk),
        .rst_n         (rst_n),
        .dom_rst       (dom_rst),
        .reg_valid     (reg_valid),
        .reg_write     (reg_write),
        .reg_addr      (reg_addr),
        .reg_wdata     (reg_wdata),
        .reg_rdata     (reg_rdata),
        .reg_hit       (reg_hit),
        .cmd_valid     (cmd_valid),
        .cmd_dom       (cmd_dom),
        .cmd_op        (cmd_op),
        .cmd_value     (cmd_value),
        .local_time    (local_time),
        .dom_time      (dom_time),
        .dom_step_epoch(dom_step_epoch),
        .tod_sec       (tod_sec),
        .tod_ns        (tod_ns),
        .tod_frac      (tod_frac),
        .tod_epoch     (tod_epoch),
        .irq_event     (irq_event)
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

    reg [   TW-1:0] local_past_reg;
    reg [ND*EW-1:0] epoch_past_reg;

    always @(posedge clk) begin
        local_past_reg <= local_time;
        epoch_past_reg <= dom_step_epoch;
    end

    wire local_wrap = (local_past_reg[`ATW_TIME_SEC] == {`ATW_SEC_W{1'b1}})
                   && (local_time[`ATW_TIME_SEC] == {`ATW_SEC_W{1'b0}});

    integer d;

    // Check the LocalClock, the time-of-day split and the step event
    always @(*) begin
        if (started_reg && rst_n) begin
            assert (local_time[`ATW_TIME_NS] < NS_PER_SEC);
            for (d = 0; d < ND; d = d + 1) begin
                assert (dom_time[d*TW+32+:30] < NS_PER_SEC);
                assert (tod_sec[d*48+:48] == dom_time[d*TW+62+:48]);
                assert (tod_ns[d*30+:30] == dom_time[d*TW+32+:30]);
                assert (tod_frac[d*16+:16] == dom_time[d*TW+16+:16]);
                assert (tod_epoch[d*EW+:EW] == dom_step_epoch[d*EW+:EW]);
            end
        end
        if (past_valid_reg && rst_n) begin
            assert ((local_time >= local_past_reg) || local_wrap);
            assert (irq_event[`ATW_IRQ_STEP] == (dom_step_epoch != epoch_past_reg));
        end
    end

    // Hold the shared step pipeline in range, so the checks are inductive.
    // These name domains 0 and 1, so the harness runs with two domains only.
    always @(*) begin
        if (started_reg) begin
            assert (dut.u_adj.target_reg[61:32] < NS_PER_SEC);
            assert (!dut.u_adj.first_valid_reg || (dut.u_adj.first_dom_reg < 2'd2));
            assert (!dut.u_adj.second_valid_reg || (dut.u_adj.second_dom_reg < 2'd2));
            assert (!dut.u_adj.third_valid_reg || (dut.u_adj.third_dom_reg < 2'd2));
            assert (dut.g_dom[0].u_dom.stepped_reg == (dom_step_epoch[0+:EW] != epoch_past_reg[0+:EW]) || !past_valid_reg);
            assert (dut.g_dom[1].u_dom.stepped_reg == (dom_step_epoch[EW+:EW] != epoch_past_reg[EW+:EW]) || !past_valid_reg);
        end
    end

endmodule
