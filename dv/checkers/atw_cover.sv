// Functional cover points

`include "atw_defs.vh"

// Reset landing in each state of atw_pdelay_calc
module atw_pdelay_calc_reset_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       soft_rst,
    input logic [4:0] state
);

    // Count a reset only after the machine has run, so power-up is left out
    bit ran = 1'b0;
    always_ff @(posedge clk) if (rst_n && !soft_rst) ran <= 1'b1;
    wire landing = ran && (!rst_n || soft_rst);

    default clocking cb @(posedge clk);
    endclocking

    c_reset_pdelay_calc_idle: cover property (landing && state == 5'd0);
    c_reset_pdelay_calc_parts: cover property (landing && state == 5'd1);
    c_reset_pdelay_calc_seconds: cover property (landing && state == 5'd2);
    c_reset_pdelay_calc_ivl: cover property (landing && state == 5'd3);
    c_reset_pdelay_calc_corr: cover property (landing && state == 5'd4);
    c_reset_pdelay_calc_mul_req: cover property (landing && state == 5'd5);
    c_reset_pdelay_calc_mul_wait: cover property (landing && state == 5'd6);
    c_reset_pdelay_calc_mean: cover property (landing && state == 5'd7);
    c_reset_pdelay_calc_sel_push: cover property (landing && state == 5'd8);
    c_reset_pdelay_calc_sel_wait: cover property (landing && state == 5'd9);
    c_reset_pdelay_calc_check: cover property (landing && state == 5'd10);
    c_reset_pdelay_calc_compare: cover property (landing && state == 5'd11);
    c_reset_pdelay_calc_gate: cover property (landing && state == 5'd12);
    c_reset_pdelay_calc_nrr_parts: cover property (landing && state == 5'd13);
    c_reset_pdelay_calc_nrr_seconds: cover property (landing && state == 5'd14);
    c_reset_pdelay_calc_nrr_ivl: cover property (landing && state == 5'd15);
    c_reset_pdelay_calc_nrr_corr: cover property (landing && state == 5'd16);
    c_reset_pdelay_calc_nrr_fit: cover property (landing && state == 5'd17);
    c_reset_pdelay_calc_div_req: cover property (landing && state == 5'd18);
    c_reset_pdelay_calc_fetch: cover property (landing && state == 5'd19);

endmodule

bind atw_pdelay_calc atw_pdelay_calc_reset_cov u_atw_pdelay_calc_reset_cov (
    .clk     (clk),
    .rst_n   (rst_n),
    .soft_rst(1'b0),
    .state   (state_reg)
);

// Reset landing in each state of atw_sync_seq
module atw_sync_seq_reset_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       soft_rst,
    input logic [3:0] state
);

    // Count a reset only after the machine has run, so power-up is left out
    bit ran = 1'b0;
    always_ff @(posedge clk) if (rst_n && !soft_rst) ran <= 1'b1;
    wire landing = ran && (!rst_n || soft_rst);

    default clocking cb @(posedge clk);
    endclocking

    c_reset_sync_seq_idle: cover property (landing && state == 4'd0);
    c_reset_sync_seq_mul_wait: cover property (landing && state == 4'd1);
    c_reset_sync_seq_up_mul: cover property (landing && state == 4'd2);
    c_reset_sync_seq_rate_mul: cover property (landing && state == 4'd3);
    c_reset_sync_seq_link_mul: cover property (landing && state == 4'd4);
    c_reset_sync_seq_link_sum: cover property (landing && state == 4'd5);
    c_reset_sync_seq_total: cover property (landing && state == 4'd6);
    c_reset_sync_seq_sample: cover property (landing && state == 4'd7);
    c_reset_sync_seq_normal: cover property (landing && state == 4'd8);
    c_reset_sync_seq_publish: cover property (landing && state == 4'd9);
    c_reset_sync_seq_rl_parts: cover property (landing && state == 4'd10);
    c_reset_sync_seq_rl_span: cover property (landing && state == 4'd11);
    c_reset_sync_seq_rl_resid: cover property (landing && state == 4'd12);
    c_reset_sync_seq_rl_mul: cover property (landing && state == 4'd13);
    c_reset_sync_seq_rl_post: cover property (landing && state == 4'd14);

endmodule

bind atw_sync_seq atw_sync_seq_reset_cov u_atw_sync_seq_reset_cov (
    .clk     (clk),
    .rst_n   (rst_n),
    .soft_rst(1'b0),
    .state   (state_reg)
);

// Reset landing in each state of atw_servo
module atw_servo_reset_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       soft_rst,
    input logic [3:0] state
);

    // Count a reset only after the machine has run, so power-up is left out
    bit ran = 1'b0;
    always_ff @(posedge clk) if (rst_n && !soft_rst) ran <= 1'b1;
    wire landing = ran && (!rst_n || soft_rst);

    default clocking cb @(posedge clk);
    endclocking

    c_reset_servo_idle: cover property (landing && state == 4'd0);
    c_reset_servo_check: cover property (landing && state == 4'd1);
    c_reset_servo_mul_sec: cover property (landing && state == 4'd2);
    c_reset_servo_wait_sec: cover property (landing && state == 4'd3);
    c_reset_servo_gate: cover property (landing && state == 4'd4);
    c_reset_servo_median: cover property (landing && state == 4'd5);
    c_reset_servo_decide: cover property (landing && state == 4'd6);
    c_reset_servo_mul_p: cover property (landing && state == 4'd7);
    c_reset_servo_mul_i: cover property (landing && state == 4'd8);
    c_reset_servo_wait_pi: cover property (landing && state == 4'd9);
    c_reset_servo_output: cover property (landing && state == 4'd10);
    c_reset_servo_commit: cover property (landing && state == 4'd11);

endmodule

bind atw_servo atw_servo_reset_cov u_atw_servo_reset_cov (
    .clk     (clk),
    .rst_n   (rst_n),
    .soft_rst(1'b0),
    .state   (eng_state_reg)
);

// Reset landing in each state of atw_servo_dom
module atw_servo_dom_reset_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       soft_rst,
    input logic [1:0] state
);

    // Count a reset only after the machine has run, so power-up is left out
    bit ran = 1'b0;
    always_ff @(posedge clk) if (rst_n && !soft_rst) ran <= 1'b1;
    wire landing = ran && (!rst_n || soft_rst);

    default clocking cb @(posedge clk);
    endclocking

    c_reset_servo_dom_free: cover property (landing && state == 2'd0);
    c_reset_servo_dom_acquire: cover property (landing && state == 2'd1);
    c_reset_servo_dom_locked: cover property (landing && state == 2'd2);
    c_reset_servo_dom_holdover: cover property (landing && state == 2'd3);

endmodule

bind atw_servo_dom atw_servo_dom_reset_cov u_atw_servo_dom_reset_cov (
    .clk     (clk),
    .rst_n   (rst_n),
    .soft_rst(dom_rst),
    .state   (state_reg)
);

// Reset landing in each state of atw_io
module atw_io_reset_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       soft_rst,
    input logic [3:0] state
);

    // Count a reset only after the machine has run, so power-up is left out
    bit ran = 1'b0;
    always_ff @(posedge clk) if (rst_n && !soft_rst) ran <= 1'b1;
    wire landing = ran && (!rst_n || soft_rst);

    default clocking cb @(posedge clk);
    endclocking

    c_reset_io_idle: cover property (landing && state == 4'd0);
    c_reset_io_diff: cover property (landing && state == 4'd1);
    c_reset_io_mul: cover property (landing && state == 4'd2);
    c_reset_io_div: cover property (landing && state == 4'd3);
    c_reset_io_wait: cover property (landing && state == 4'd4);
    c_reset_io_margin: cover property (landing && state == 4'd5);
    c_reset_io_add: cover property (landing && state == 4'd6);
    c_reset_io_add_wait: cover property (landing && state == 4'd7);
    c_reset_io_fall: cover property (landing && state == 4'd8);
    c_reset_io_fall_wait: cover property (landing && state == 4'd9);
    c_reset_io_arm: cover property (landing && state == 4'd10);

endmodule

bind atw_io atw_io_reset_cov u_atw_io_reset_cov (
    .clk     (clk),
    .rst_n   (rst_n),
    .soft_rst(1'b0),
    .state   (eng_state_reg)
);

// Reset landing in each state of atw_arith
module atw_arith_reset_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       soft_rst,
    input logic [1:0] state
);

    // Count a reset only after the machine has run, so power-up is left out
    bit ran = 1'b0;
    always_ff @(posedge clk) if (rst_n && !soft_rst) ran <= 1'b1;
    wire landing = ran && (!rst_n || soft_rst);

    default clocking cb @(posedge clk);
    endclocking

    c_reset_arith_idle: cover property (landing && state == 2'd0);
    c_reset_arith_prep: cover property (landing && state == 2'd1);
    c_reset_arith_iter: cover property (landing && state == 2'd2);
    c_reset_arith_fix: cover property (landing && state == 2'd3);

endmodule

bind atw_arith atw_arith_reset_cov u_atw_arith_reset_cov (
    .clk     (clk),
    .rst_n   (rst_n),
    .soft_rst(1'b0),
    .state   (div_state_reg)
);

// Reset landing in each state of atw_tx_build
module atw_tx_build_reset_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       soft_rst,
    input logic [1:0] state
);

    // Count a reset only after the machine has run, so power-up is left out
    bit ran = 1'b0;
    always_ff @(posedge clk) if (rst_n && !soft_rst) ran <= 1'b1;
    wire landing = ran && (!rst_n || soft_rst);

    default clocking cb @(posedge clk);
    endclocking

    c_reset_tx_build_idle: cover property (landing && state == 2'd0);
    c_reset_tx_build_prep: cover property (landing && state == 2'd1);
    c_reset_tx_build_send: cover property (landing && state == 2'd2);

endmodule

bind atw_tx_build atw_tx_build_reset_cov u_atw_tx_build_reset_cov (
    .clk     (clk),
    .rst_n   (rst_n),
    .soft_rst(port_rst),
    .state   (state_reg)
);

// Reset landing in each relay state of atw_sync_relay
module atw_sync_relay_reset_cov #(
    parameter NDP = 16
) (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] dp_state[NDP]
);

    bit ran = 1'b0;
    always_ff @(posedge clk) if (rst_n) ran <= 1'b1;

    // Find the states held by any domain and port pair
    logic [3:0] held;
    always_comb begin
        held = 4'd0;
        for (int k = 0; k < NDP; k++) held[dp_state[k]] = 1'b1;
    end

    default clocking cb @(posedge clk);
    endclocking

    c_reset_sync_relay_idle: cover property (ran && !rst_n && held[0]);
    c_reset_sync_relay_sync_due: cover property (ran && !rst_n && held[1]);
    c_reset_sync_relay_wait_rec: cover property (ran && !rst_n && held[2]);
    c_reset_sync_relay_rec_in: cover property (ran && !rst_n && held[3]);

endmodule

bind atw_sync_relay atw_sync_relay_reset_cov #(
    .NDP(NUM_DOMAINS * NUM_PORTS)
) u_atw_sync_relay_reset_cov (
    .clk     (clk),
    .rst_n   (rst_n),
    .dp_state(dp_state_reg)
);

// Reset landing in each fetch state of atw_eng_front
module atw_eng_front_reset_cov (
    input logic clk,
    input logic rst_n,
    input logic fetch,
    input logic granted,
    input logic item_valid
);

    bit ran = 1'b0;
    always_ff @(posedge clk) if (rst_n) ran <= 1'b1;
    wire landing = ran && !rst_n;

    default clocking cb @(posedge clk);
    endclocking

    c_reset_eng_front_idle: cover property (landing && !fetch && !item_valid);
    c_reset_eng_front_request: cover property (landing && fetch && !granted);
    c_reset_eng_front_granted: cover property (landing && fetch && granted);
    c_reset_eng_front_item: cover property (landing && item_valid);

endmodule

bind atw_eng_front atw_eng_front_reset_cov u_atw_eng_front_reset_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .fetch     (fetch_reg),
    .granted   (granted_reg),
    .item_valid(item_valid_reg)
);

// Servo state transitions of atw_servo_dom
module atw_servo_dom_step_cov (
    input logic                    clk,
    input logic                    rst_n,
    input logic [`ATW_SERVO_W-1:0] state,
    input logic [`ATW_SERVO_W-1:0] state_next
);

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    c_servo_free_to_acquire: cover property (state == `ATW_SERVO_FREE &&
                                             state_next == `ATW_SERVO_ACQUIRE);
    c_servo_acquire_to_locked: cover property (state == `ATW_SERVO_ACQUIRE &&
                                               state_next == `ATW_SERVO_LOCKED);
    c_servo_acquire_to_holdover: cover property (state == `ATW_SERVO_ACQUIRE &&
                                                 state_next == `ATW_SERVO_HOLDOVER);
    c_servo_acquire_to_free: cover property (state == `ATW_SERVO_ACQUIRE &&
                                             state_next == `ATW_SERVO_FREE);
    c_servo_locked_to_acquire: cover property (state == `ATW_SERVO_LOCKED &&
                                               state_next == `ATW_SERVO_ACQUIRE);
    c_servo_locked_to_holdover: cover property (state == `ATW_SERVO_LOCKED &&
                                                state_next == `ATW_SERVO_HOLDOVER);
    c_servo_locked_to_free: cover property (state == `ATW_SERVO_LOCKED &&
                                            state_next == `ATW_SERVO_FREE);
    c_servo_holdover_to_acquire: cover property (state == `ATW_SERVO_HOLDOVER &&
                                                 state_next == `ATW_SERVO_ACQUIRE);
    c_servo_holdover_to_free: cover property (state == `ATW_SERVO_HOLDOVER &&
                                              state_next == `ATW_SERVO_FREE);

endmodule

bind atw_servo_dom atw_servo_dom_step_cov u_atw_servo_dom_step_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .state     (state_reg),
    .state_next(state_next)
);

// Parser rejections and drops of atw_port_rx, one per counter
module atw_port_rx_cov (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] count_event
);

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    c_rx_reject_fcs: cover property (count_event[3]);
    c_rx_reject_truncated: cover property (count_event[4]);
    c_rx_reject_version: cover property (count_event[5]);
    c_rx_reject_type: cover property (count_event[6]);
    c_rx_reject_length: cover property (count_event[7]);
    c_rx_reject_domain: cover property (count_event[8]);
    c_rx_reject_sdo: cover property (count_event[9]);
    c_rx_reject_reserved: cover property (count_event[10]);
    c_rx_drop_pdelay: cover property (count_event[11]);
    c_rx_drop_sync: cover property (count_event[12]);
    c_rx_drop_announce: cover property (count_event[13]);
    c_rx_drop_trace: cover property (count_event[14]);
    c_rx_drop_epoch: cover property (count_event[15]);

endmodule

bind atw_port_rx atw_port_rx_cov u_atw_port_rx_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .count_event(event_reg)
);

// Full descriptor class queues of atw_desc_store
module atw_desc_store_cov #(
    parameter LEVEL_W = 3
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [`ATW_NUM_CLASSES*LEVEL_W-1:0] level
);

    localparam [LEVEL_W-1:0] DEPTH = `ATW_CLASS_FIFO_DEPTH;

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    c_full_desc_pdelay: cover property (level[`ATW_CLASS_PDELAY*LEVEL_W+:LEVEL_W] == DEPTH);
    c_full_desc_sync: cover property (level[`ATW_CLASS_SYNC*LEVEL_W+:LEVEL_W] == DEPTH);
    c_full_desc_announce: cover property (level[`ATW_CLASS_ANNOUNCE*LEVEL_W+:LEVEL_W] == DEPTH);

endmodule

bind atw_desc_store atw_desc_store_cov #(
    .LEVEL_W(LEVEL_W)
) u_atw_desc_store_cov (
    .clk  (clk),
    .rst_n(rst_n),
    .level(level_reg)
);

// Every slot of the TX body memory in use
module atw_tx_store_cov (
    input logic                      clk,
    input logic                      rst_n,
    input logic [`ATW_TXB_SLOTS-1:0] used
);

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    c_full_tx_store: cover property (&used);

endmodule

bind atw_tx_store atw_tx_store_cov u_atw_tx_store_cov (
    .clk  (clk),
    .rst_n(rst_n),
    .used (used_reg)
);

// Full record and software timestamp stores of atw_tsu
module atw_tsu_cov #(
    parameter FIFO_DEPTH = 16,
    parameter LEVEL_W = 5
) (
    input logic               clk,
    input logic               rst_n,
    input logic [LEVEL_W-1:0] rec_level,
    input logic [LEVEL_W-1:0] sw_level
);

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    c_full_tsu_rec_store: cover property (rec_level == FIFO_DEPTH);
    c_full_tsu_sw_store: cover property (sw_level == FIFO_DEPTH);

endmodule

bind atw_tsu atw_tsu_cov #(
    .FIFO_DEPTH(FIFO_DEPTH),
    .LEVEL_W   (LEVEL_W)
) u_atw_tsu_cov (
    .clk      (clk),
    .rst_n    (rst_n),
    .rec_level(rec_level),
    .sw_level (sw_level)
);

// Full event FIFO of atw_io
module atw_io_fifo_cov #(
    parameter FIFO_DEPTH = 16,
    parameter LVLW = 5
) (
    input logic            clk,
    input logic            rst_n,
    input logic [LVLW-1:0] level
);

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    c_full_fifo_io_event: cover property (level == FIFO_DEPTH);

endmodule

bind atw_io atw_io_fifo_cov #(
    .FIFO_DEPTH(FIFO_DEPTH),
    .LVLW      (LVLW)
) u_atw_io_fifo_cov (
    .clk  (clk),
    .rst_n(rst_n),
    .level(fifo_level)
);

// Full write buffer of any port of atw_trace
module atw_trace_cov #(
    parameter NUM_PORTS = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [NUM_PORTS*2-1:0] level
);

    logic full;
    always_comb begin
        full = 1'b0;
        for (int p = 0; p < NUM_PORTS; p++) full |= (level[p*2+:2] == 2'd2);
    end

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    c_full_fifo_trace_wbuf: cover property (full);

endmodule

bind atw_trace atw_trace_cov #(
    .NUM_PORTS(NUM_PORTS)
) u_atw_trace_cov (
    .clk  (clk),
    .rst_n(rst_n),
    .level(wbuf_level)
);

// Full pathTrace and body FIFOs of atw_tx_build
module atw_tx_build_fifo_cov #(
    parameter TRACE_DEPTH = 4,
    parameter LEVEL_W = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic [LEVEL_W-1:0] trace_level,
    input logic [        1:0] body_level
);

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    c_full_fifo_tx_trace: cover property (trace_level == TRACE_DEPTH);
    c_full_fifo_tx_body: cover property (body_level == 2'd2);

endmodule

bind atw_tx_build atw_tx_build_fifo_cov #(
    .TRACE_DEPTH(TRACE_DEPTH),
    .LEVEL_W    (LEVEL_W)
) u_atw_tx_build_fifo_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .trace_level(fifo_level),
    .body_level (body_level)
);

// Two Pdelay responders answering one request
module atw_pdelay_init_cov (
    input logic clk,
    input logic rst_n,
    input logic multi
);

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    c_event_two_responders: cover property (multi);

endmodule

bind atw_pdelay_init atw_pdelay_init_cov u_atw_pdelay_init_cov (
    .clk  (clk),
    .rst_n(rst_n),
    .multi(irq_multi_reg)
);

// Sync accepted while the previous two-step Sync still waits for its Follow_Up
module atw_sync_slave_cov (
    input logic clk,
    input logic rst_n,
    input logic accept,
    input logic pending
);

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    c_event_fu_after_next_sync: cover property (accept && pending);

endmodule

bind atw_sync_slave atw_sync_slave_cov u_atw_sync_slave_cov (
    .clk    (clk),
    .rst_n  (rst_n),
    .accept (cmd_accept),
    .pending(pend_valid_reg[cmd_dom])
);

// Port speed change while a frame is open on PHY TX or PHY RX
module atw_port_cov (
    input logic clk,
    input logic rst_n,
    input logic port_speed,
    input logic tx_valid,
    input logic tx_sof,
    input logic tx_eof,
    input logic rx_valid,
    input logic rx_sof,
    input logic rx_eof
);

    logic speed_last;
    logic tx_open;
    logic rx_open;

    // Track the open frames
    always_ff @(posedge clk) begin
        if (!rst_n) begin
            speed_last <= port_speed;
            tx_open    <= 1'b0;
            rx_open    <= 1'b0;
        end else begin
            speed_last <= port_speed;
            if (tx_valid) tx_open <= tx_sof ? !tx_eof : (tx_open && !tx_eof);
            if (rx_valid) rx_open <= rx_sof ? !rx_eof : (rx_open && !rx_eof);
        end
    end

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    c_event_speed_change_traffic: cover property ((port_speed != speed_last) && (tx_open || rx_open));

endmodule

bind atw_port atw_port_cov u_atw_port_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .port_speed(port_speed),
    .tx_valid  (m_phy_tx_valid && m_phy_tx_ready),
    .tx_sof    (m_phy_tx_sof),
    .tx_eof    (m_phy_tx_eof),
    .rx_valid  (s_phy_rx_valid),
    .rx_sof    (s_phy_rx_sof),
    .rx_eof    (s_phy_rx_eof)
);
