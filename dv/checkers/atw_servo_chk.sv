// Servo checker

`include "atw_defs.vh"

module atw_servo_chk #(
    parameter NUM_DOMAINS = 4
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [NUM_DOMAINS-1:0]              dom_rst,
    input logic [NUM_DOMAINS*4-1:0]            dom_epoch,
    input logic [NUM_DOMAINS*4-1:0]            dom_step_epoch,
    input logic                                cmd_valid,
    input logic [1:0]                          cmd_dom,
    input logic [1:0]                          cmd_op,
    input logic [109:0]                        cmd_value,
    input logic [NUM_DOMAINS*31-1:0]           cfg_clamp_bus,
    input logic                                mul_req_valid,
    input logic                                mul_req_ready,
    input logic [47:0]                         mul_req_a,
    input logic [31:0]                         mul_req_b,
    input logic [7:0]                          mul_req_tag,
    input logic                                eng_push,
    input logic [1:0]                          eng_dom_reg,
    input logic [3:0]                          eng_step_epoch_reg,
    input logic [3:0]                          eng_dom_epoch_reg,
    input logic                                smp_valid,
    input logic                                smp_ready,
    input logic [NUM_DOMAINS*2-1:0]            state,
    input logic                                eng_commit,
    input logic [23:0]                         p_hold_reg,
    input logic [NUM_DOMAINS*48-1:0]           dom_integral_bus
);

    localparam logic [1:0] OP_FREQ = 2'd0;
    localparam logic [1:0] OP_STEP = 2'd1;
    // Hold expiry, arbitration behind the engine and the zero adjusts
    localparam int HOLD_BOUND = 16;

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // Clamp the frequency command, allowing for a clamp written while a sample was in flight
    logic [NUM_DOMAINS*31-1:0] clamp_delay [0:2];
    logic [30:0] clamp_now;
    logic [30:0] clamp_late;
    logic signed [31:0] freq_value;
    logic [31:0] freq_mag;
    assign clamp_now  = cfg_clamp_bus[cmd_dom*31 +: 31];
    assign clamp_late = clamp_delay[2][cmd_dom*31 +: 31];

    always_ff @(posedge clk) begin
        clamp_delay[0] <= cfg_clamp_bus;
        clamp_delay[1] <= clamp_delay[0];
        clamp_delay[2] <= clamp_delay[1];
    end
    assign freq_value = cmd_value[31:0];
    assign freq_mag   = freq_value[31] ? -freq_value : freq_value;

    // Compare outside the properties in public nets, which the properties
    // sample in place of the clamp history and the command value
    logic freq_clamped  /*verilator public_flat_rd*/;
    logic freq_extended /*verilator public_flat_rd*/;

    assign freq_clamped  = (freq_mag <= clamp_now) || (freq_mag <= clamp_late);
    assign freq_extended = cmd_value[109:32] == {78{cmd_value[31]}};

    assert property ((cmd_valid && (cmd_op == OP_FREQ)) |-> freq_clamped)
        else $error("atw_servo: FREQ %0d beyond clamp %0d for domain %0d",
                    freq_value, clamp_now, cmd_dom);
    assert property ((cmd_valid && (cmd_op == OP_FREQ)) |-> freq_extended)
        else $error("atw_servo: FREQ value not sign extended");
    assert property (cmd_valid |-> ((cmd_op == OP_FREQ) || (cmd_op == OP_STEP)))
        else $error("atw_servo: unexpected clock op %0d", cmd_op);
    assert property (cmd_valid |-> ({30'd0, cmd_dom} < NUM_DOMAINS))
        else $error("atw_servo: command for domain %0d", cmd_dom);

    // Keep the frequency in holdover and step only in acquire
    logic [NUM_DOMAINS*2-1:0] state_prev;
    logic [1:0] cmd_state;
    always_ff @(posedge clk) state_prev <= state;
    assign cmd_state = state_prev[cmd_dom*2 +: 2];
    assert property (cmd_valid |-> (cmd_state != `ATW_SERVO_HOLDOVER))
        else $error("atw_servo: command for domain %0d in holdover", cmd_dom);
    assert property ((cmd_valid && (cmd_op == OP_STEP)) |-> (cmd_state == `ATW_SERVO_ACQUIRE))
        else $error("atw_servo: STEP of domain %0d outside acquire", cmd_dom);

    // Accept no sample with a stale epoch
    assert property (eng_push |->
                     ((eng_step_epoch_reg == dom_step_epoch[eng_dom_reg*4 +: 4]) &&
                      (eng_dom_epoch_reg == dom_epoch[eng_dom_reg*4 +: 4]) &&
                      !dom_rst[eng_dom_reg]))
        else $error("atw_servo: stale sample accepted for domain %0d", eng_dom_reg);

    // Hold a multiplier request until it is taken
    assert property ((mul_req_valid && !mul_req_ready) |=>
                     (mul_req_valid && $stable(mul_req_a) && $stable(mul_req_b) &&
                      $stable(mul_req_tag)))
        else $error("atw_servo: multiplier request dropped or changed while waiting");

    // Take a sample only when ready
    assert property ((smp_valid && smp_ready) |=> !smp_ready)
        else $error("atw_servo: sample taken while busy");

    // Step each domain at most once per step epoch
    genvar d;
    generate
        for (d = 0; d < NUM_DOMAINS; d = d + 1) begin : g_dom
            logic       stepped;
            logic [3:0] epoch_seen;
            wire        step_here = cmd_valid && (cmd_op == OP_STEP) && (cmd_dom == d);
            wire        epoch_moved = (dom_step_epoch[d*4 +: 4] != epoch_seen);

            always_ff @(posedge clk) begin
                epoch_seen <= dom_step_epoch[d*4 +: 4];
                if (!rst_n) begin
                    stepped <= 1'b0;
                end else if (epoch_moved) begin
                    stepped <= step_here;
                end else if (step_here) begin
                    stepped <= 1'b1;
                end
            end

            assert property (step_here |-> (!stepped || epoch_moved))
                else $error("atw_servo: second STEP of domain %0d without an epoch change", d);

            // Track the time since the last PI command of the domain
            logic        hold_armed;
            logic [24:0] hold_since;
            logic [23:0] hold_limit;
            wire         freq_here = cmd_valid && (cmd_op == OP_FREQ) && (cmd_dom == d);
            wire         hold_due = hold_armed && (hold_since >= {1'b0, hold_limit});
            wire         dom_idle = (state[d*2 +: 2] == `ATW_SERVO_FREE) ||
                                    (state[d*2 +: 2] == `ATW_SERVO_HOLDOVER) || dom_rst[d];
            wire signed [31:0] whole = dom_integral_bus[d*48+16 +: 32];
            wire signed [31:0] clamp_d = {1'b0, cfg_clamp_bus[d*31 +: 31]};
            wire signed [31:0] clamp_old = {1'b0, clamp_delay[1][d*31 +: 31]};
            wire signed [31:0] expect_now = (whole > clamp_d) ? clamp_d :
                                            (whole < -clamp_d) ? -clamp_d : whole;
            wire signed [31:0] expect_old = (whole > clamp_old) ? clamp_old :
                                            (whole < -clamp_old) ? -clamp_old : whole;

            always_ff @(posedge clk) begin
                if (!rst_n || dom_idle) begin
                    hold_armed <= 1'b0;
                    hold_since <= '0;
                end else if (eng_commit && (eng_dom_reg == d)) begin
                    hold_armed <= (p_hold_reg != 24'd0);
                    hold_limit <= p_hold_reg;
                    hold_since <= '0;
                end else begin
                    if (hold_since != '1) hold_since <= hold_since + 25'd1;
                    if (freq_here && hold_due) hold_armed <= 1'b0;
                end
            end

            // Send the integral-only FREQ soon after P_HOLD runs out, and no sooner
            assert property (hold_armed && !dom_idle |->
                             (hold_since <= {1'b0, hold_limit} + HOLD_BOUND))
                else $error("atw_servo: no integral-only FREQ for domain %0d within %0d cycles of P_HOLD",
                            d, HOLD_BOUND);
            assert property ((freq_here && hold_armed && (hold_since != '0)) |-> hold_due)
                else $error("atw_servo: FREQ for domain %0d %0d cycles after a PI sample, before P_HOLD",
                            d, hold_since);
            logic hold_value_ok /*verilator public_flat_rd*/;

            assign hold_value_ok = (freq_value == expect_now) || (freq_value == expect_old);

            assert property ((freq_here && hold_due) |-> hold_value_ok)
                else $error("atw_servo: hold FREQ %0d for domain %0d, integral part %0d",
                            freq_value, d, expect_now);
        end
    endgenerate

endmodule

bind atw_servo atw_servo_chk #(
    .NUM_DOMAINS(NUM_DOMAINS)
) u_atw_servo_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .dom_rst           (dom_rst),
    .dom_epoch         (dom_epoch),
    .dom_step_epoch    (dom_step_epoch),
    .cmd_valid         (cmd_valid),
    .cmd_dom           (cmd_dom),
    .cmd_op            (cmd_op),
    .cmd_value         (cmd_value),
    .cfg_clamp_bus     (cfg_clamp_bus),
    .mul_req_valid     (mul_req_valid),
    .mul_req_ready     (mul_req_ready),
    .mul_req_a         (mul_req_a),
    .mul_req_b         (mul_req_b),
    .mul_req_tag       (mul_req_tag),
    .eng_push          (eng_push),
    .eng_dom_reg       (eng_dom_reg),
    .eng_step_epoch_reg(eng_step_epoch_reg),
    .eng_dom_epoch_reg (eng_dom_epoch_reg),
    .smp_valid         (smp_valid),
    .smp_ready         (smp_ready),
    .state             (state),
    .eng_commit        (eng_commit),
    .p_hold_reg        (p_hold_reg),
    .dom_integral_bus  (dom_integral_bus)
);
