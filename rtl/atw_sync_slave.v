// Atwater-PTP sync slave-side state

`include "atw_defs.vh"

module atw_sync_slave #(
    parameter NUM_PORTS    = 4,
    parameter NUM_DOMAINS  = 4,
    parameter PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    parameter DOM_INDEX_W  = (NUM_DOMAINS > 1) ? $clog2(NUM_DOMAINS) : 1
) (
    input wire                                clk,
    input wire                                rst_n,
    input wire [               NUM_PORTS-1:0] port_rst,
    input wire [             NUM_DOMAINS-1:0] dom_rst,
    input wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0] dom_step_epoch,
    input wire [             NUM_DOMAINS-1:0] is_gm,
    input wire [             NUM_DOMAINS-1:0] slave_valid,
    input wire [NUM_DOMAINS*PORT_INDEX_W-1:0] slave_port,
    input wire [          NUM_DOMAINS*32-1:0] cfg_interval,
    input wire [          NUM_DOMAINS*32-1:0] cfg_timeout,

    input wire [ DOM_INDEX_W-1:0] cmd_dom,
    input wire                    cmd_accept,
    input wire                    cmd_fu_match,
    input wire                    cmd_rx_timeout,
    input wire                    cmd_pend_expire,
    input wire                    cmd_gm_tick,
    input wire [            15:0] acc_seq,
    input wire [PORT_INDEX_W-1:0] acc_port,
    input wire                    acc_two_step,
    input wire [`ATW_EPOCH_W-1:0] acc_step,

    input  wire [ DOM_INDEX_W-1:0] rd_dom,
    output wire                    rd_last_valid,
    output wire [            15:0] rd_last_seq,
    output wire                    rd_pend_valid,
    output wire [            15:0] rd_pend_seq,
    output wire [PORT_INDEX_W-1:0] rd_pend_port,
    output wire                    rd_step_fresh,

    output wire                   timer_any,
    output wire [DOM_INDEX_W-1:0] timer_dom,
    output wire                   timer_rx,
    output wire                   timer_pend,

    output wire [   NUM_DOMAINS-1:0] sync_loss,
    output wire [   NUM_DOMAINS-1:0] last_valid,
    output wire [NUM_DOMAINS*16-1:0] last_seq
);

    localparam NP = NUM_PORTS;
    localparam ND = NUM_DOMAINS;
    localparam PW = PORT_INDEX_W;
    localparam DIW = DOM_INDEX_W;
    localparam EW = `ATW_EPOCH_W;

    // Free-running cycle count
    reg  [   31:0] now_reg;
    wire [   31:0] now_next;

    // Last accepted Sync
    reg  [ ND-1:0] last_valid_reg;
    reg  [ ND-1:0] last_valid_next;
    reg  [   15:0] last_seq_reg    [0:ND-1];
    reg  [   15:0] last_seq_next   [0:ND-1];

    // Sync waiting for its Follow_Up, always the last accepted one
    reg  [ ND-1:0] pend_valid_reg;
    reg  [ ND-1:0] pend_valid_next;
    reg  [ PW-1:0] pend_port_reg   [0:ND-1];
    reg  [ PW-1:0] pend_port_next  [0:ND-1];

    // Domain time of the last accepted Sync still in the domain's step epoch
    reg  [ ND-1:0] step_fresh_reg;
    reg  [ ND-1:0] step_fresh_next;
    reg  [ EW-1:0] step_seen_reg   [0:ND-1];

    // Timers and role tracking
    reg  [ ND-1:0] pend_due_reg;
    reg  [ ND-1:0] pend_due_next;
    reg  [   31:0] pend_at_reg     [0:ND-1];
    reg  [   31:0] pend_at_next    [0:ND-1];
    reg  [ ND-1:0] rx_armed_reg;
    reg  [ ND-1:0] rx_armed_next;
    reg  [ ND-1:0] rx_due_reg;
    reg  [ ND-1:0] rx_due_next;
    reg  [   31:0] rx_at_reg       [0:ND-1];
    reg  [   31:0] rx_at_next      [0:ND-1];
    reg  [ ND-1:0] gm_prev_reg;
    reg  [ ND-1:0] gm_prev_next;
    reg  [ ND-1:0] gm_due_reg;
    reg  [ ND-1:0] gm_due_next;
    reg  [   31:0] gm_at_reg       [0:ND-1];
    reg  [   31:0] gm_at_next      [0:ND-1];
    wire [   31:0] gm_grid_next    [0:ND-1];
    reg  [ ND-1:0] slave_seen_reg;
    reg  [ ND-1:0] slave_seen_next;
    reg  [ PW-1:0] slave_prev_reg  [0:ND-1];
    reg  [ PW-1:0] slave_prev_next [0:ND-1];
    reg  [ ND-1:0] sync_loss_reg;
    reg  [ ND-1:0] sync_loss_next;

    wire           timer_any_value;
    wire [DIW-1:0] timer_dom_value;
    wire [ ND-1:0] timer_due;
    wire [ ND-1:0] gm_due_live;

    function automatic due;
        input [31:0] now_value;
        input [31:0] deadline;
        /* verilator lint_off UNUSEDSIGNAL */
        reg [31:0] distance;
        /* verilator lint_on UNUSEDSIGNAL */
        begin
            // Compare in wrapped order, a deadline is at most 2^31 cycles ahead
            distance = now_value - deadline;
            due      = ~distance[31];
        end
    endfunction

    assign now_next = now_reg + 32'd1;

    // Follow roles, apply commands and resets
    always @(*) begin : slave_next
        integer d;
        integer p;

        last_valid_next = last_valid_reg;
        pend_valid_next = pend_valid_reg;
        rx_armed_next   = rx_armed_reg;
        gm_prev_next    = is_gm;
        slave_seen_next = slave_valid & ~is_gm;
        sync_loss_next  = sync_loss_reg;
        step_fresh_next = step_fresh_reg;
        for (d = 0; d < ND; d = d + 1) begin
            last_seq_next[d]   = last_seq_reg[d];
            pend_port_next[d]  = pend_port_reg[d];
            pend_at_next[d]    = pend_at_reg[d];
            rx_at_next[d]      = rx_at_reg[d];
            gm_at_next[d]      = gm_at_reg[d];
            slave_prev_next[d] = slave_port[d*PW+:PW];

            // Clear the flag in the cycle the step epoch advances, so no
            // number of steps can bring the stored epoch back to the domain's
            if (dom_step_epoch[d*EW+:EW] != step_seen_reg[d]) begin
                step_fresh_next[d] = 1'b0;
            end

            // Track the grandmaster role and the slave port
            if (is_gm[d] && !gm_prev_reg[d]) begin
                gm_at_next[d] = now_reg;
            end
            if (!slave_valid[d] || is_gm[d]) begin
                rx_armed_next[d]  = 1'b0;
                sync_loss_next[d] = 1'b0;
            end else if (!slave_seen_reg[d] || (slave_prev_reg[d] != slave_port[d*PW+:PW])) begin
                rx_armed_next[d] = 1'b1;
                rx_at_next[d]    = now_reg + cfg_timeout[d*32+:32];
            end

            if ({{(32 - DIW) {1'b0}}, cmd_dom} == d) begin
                // Accept a Sync, replacing any pending one
                if (cmd_accept) begin
                    last_valid_next[d] = 1'b1;
                    last_seq_next[d]   = acc_seq;
                    pend_valid_next[d] = acc_two_step;
                    pend_port_next[d]  = acc_port;
                    pend_at_next[d]    = now_reg + cfg_interval[d*32+:32];
                    step_fresh_next[d] = acc_step == dom_step_epoch[d*EW+:EW];
                    rx_armed_next[d]   = 1'b1;
                    rx_at_next[d]      = now_reg + cfg_timeout[d*32+:32];
                    sync_loss_next[d]  = 1'b0;
                end

                // Pair or expire the pending Sync
                if (cmd_fu_match || cmd_pend_expire) begin
                    pend_valid_next[d] = 1'b0;
                end

                // Receipt timeout
                if (cmd_rx_timeout) begin
                    rx_armed_next[d]   = 1'b0;
                    last_valid_next[d] = 1'b0;
                    pend_valid_next[d] = 1'b0;
                    sync_loss_next[d]  = 1'b1;
                end

                // Next grandmaster Sync, skipping intervals already past
                if (cmd_gm_tick) begin
                    gm_at_next[d] = gm_grid_next[d];
                end
            end

            // Drop the Sync state of a port in reset
            for (p = 0; p < NP; p = p + 1) begin
                if (port_rst[p] && (pend_port_reg[d] == p[PW-1:0])) begin
                    pend_valid_next[d] = 1'b0;
                    last_valid_next[d] = 1'b0;
                end
            end

            // Clear a domain in reset
            if (dom_rst[d]) begin
                last_valid_next[d] = 1'b0;
                pend_valid_next[d] = 1'b0;
                rx_armed_next[d]   = 1'b0;
                sync_loss_next[d]  = 1'b0;
                slave_seen_next[d] = 1'b0;
                gm_prev_next[d]    = 1'b0;
            end

            // Evaluate the deadlines on the next state
            pend_due_next[d] = pend_valid_next[d] && due(now_next, pend_at_next[d]);
            rx_due_next[d]   = rx_armed_next[d] && due(now_next, rx_at_next[d]);
            gm_due_next[d]   = gm_prev_next[d] && due(now_next, gm_at_next[d]);
        end
    end

    always @(posedge clk) begin : slave_regs
        integer d;

        if (!rst_n) begin
            now_reg        <= 32'd0;
            last_valid_reg <= {ND{1'b0}};
            pend_valid_reg <= {ND{1'b0}};
            pend_due_reg   <= {ND{1'b0}};
            rx_armed_reg   <= {ND{1'b0}};
            rx_due_reg     <= {ND{1'b0}};
            gm_prev_reg    <= {ND{1'b0}};
            gm_due_reg     <= {ND{1'b0}};
            slave_seen_reg <= {ND{1'b0}};
            sync_loss_reg  <= {ND{1'b0}};
            step_fresh_reg <= {ND{1'b0}};
            for (d = 0; d < ND; d = d + 1) begin
                step_seen_reg[d]  <= {EW{1'b0}};
                last_seq_reg[d]   <= 16'd0;
                pend_port_reg[d]  <= {PW{1'b0}};
                pend_at_reg[d]    <= 32'd0;
                rx_at_reg[d]      <= 32'd0;
                gm_at_reg[d]      <= 32'd0;
                slave_prev_reg[d] <= {PW{1'b0}};
            end
        end else begin
            now_reg        <= now_next;
            last_valid_reg <= last_valid_next;
            pend_valid_reg <= pend_valid_next;
            pend_due_reg   <= pend_due_next;
            rx_armed_reg   <= rx_armed_next;
            rx_due_reg     <= rx_due_next;
            gm_prev_reg    <= gm_prev_next;
            gm_due_reg     <= gm_due_next;
            slave_seen_reg <= slave_seen_next;
            sync_loss_reg  <= sync_loss_next;
            step_fresh_reg <= step_fresh_next;
            for (d = 0; d < ND; d = d + 1) begin
                step_seen_reg[d]  <= dom_step_epoch[d*EW+:EW];
                last_seq_reg[d]   <= last_seq_next[d];
                pend_port_reg[d]  <= pend_port_next[d];
                pend_at_reg[d]    <= pend_at_next[d];
                rx_at_reg[d]      <= rx_at_next[d];
                gm_at_reg[d]      <= gm_at_next[d];
                slave_prev_reg[d] <= slave_prev_next[d];
            end
        end
    end

    // Pick the lowest domain with a due timer
    assign gm_due_live = gm_due_reg & is_gm;
    assign timer_due   = rx_due_reg | pend_due_reg | gm_due_live;

    atw_pick_lowest #(
        .N      (ND),
        .INDEX_W(DIW)
    ) u_timer_pick (
        .request(timer_due),
        .found  (timer_any_value),
        .index  (timer_dom_value)
    );

    assign timer_any     = timer_any_value;
    assign timer_dom     = timer_dom_value;
    assign timer_rx      = rx_due_reg[timer_dom_value];
    assign timer_pend    = pend_due_reg[timer_dom_value];

    // Read port
    assign rd_last_valid = last_valid_reg[rd_dom];
    assign rd_last_seq   = last_seq_reg[rd_dom];
    assign rd_pend_valid = pend_valid_reg[rd_dom];
    assign rd_pend_seq   = last_seq_reg[rd_dom];
    assign rd_pend_port  = pend_port_reg[rd_dom];
    assign rd_step_fresh = step_fresh_reg[rd_dom];

    assign sync_loss     = sync_loss_reg;
    assign last_valid    = last_valid_reg;

    genvar g;
    generate
        for (g = 0; g < ND; g = g + 1) begin : g_status
            assign last_seq[g*16+:16] = last_seq_reg[g];

            atw_interval_step u_gm_step (
                .now          (now_reg),
                .deadline     (gm_at_reg[g]),
                .interval     (cfg_interval[g*32+:32]),
                .deadline_next(gm_grid_next[g])
            );
        end
    endgenerate

endmodule
