// Atwater-PTP peer delay initiator

`include "atw_defs.vh"

module atw_pdelay_init #(
    parameter NUM_PORTS    = 4,
    parameter NUM_CNT      = 10,
    parameter PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    parameter WORD_W       = 256
) (
    input wire                              clk,
    input wire                              rst_n,
    input wire [             NUM_PORTS-1:0] port_rst,
    input wire [NUM_PORTS*`ATW_EPOCH_W-1:0] port_epoch,

    input wire        cfg_enable,
    input wire [31:0] cfg_interval,
    input wire [ 7:0] cfg_log_interval,
    input wire [31:0] cfg_timeout,
    input wire [ 7:0] cfg_allowed_lost,
    input wire [ 7:0] cfg_multi_limit,
    input wire [31:0] cfg_pause,
    input wire [31:0] cfg_delay_thresh,
    input wire        interval_write,
    input wire        disable_write,

    // Decoded item
    input  wire [ PORT_INDEX_W-1:0] item_port,
    input  wire                     timer_item,
    output wire                     timer_req,
    input  wire                     rec_take,
    input  wire                     rec_live,
    input  wire                     rec_is_req,
    input  wire [              3:0] rec_slot,
    input  wire [             15:0] rec_seq,
    input  wire [    `ATW_TS_W-1:0] rec_ts,
    output reg  [    NUM_PORTS-1:0] rec_hit,
    input  wire                     desc_take,
    input  wire [              3:0] desc_type,
    input  wire [             15:0] desc_seq,
    input  wire                     desc_two_step,
    input  wire [             47:0] desc_corr,
    input  wire [`ATW_PORTID_W-1:0] desc_src_id,
    input  wire                     desc_own_id,
    input  wire [    `ATW_TS_W-1:0] desc_ts,
    input  wire [   `ATW_WTS_W-1:0] desc_body_ts,

    // Pdelay_Req requests per port
    output wire [             NUM_PORTS-1:0] m_req_valid,
    output wire [NUM_PORTS*`ATW_TXREQ_W-1:0] m_req_data,
    input  wire [             NUM_PORTS-1:0] m_req_ready,

    // Exchange words to the state memory
    output reg                     exchange_write,
    output wire [PORT_INDEX_W-1:0] exchange_write_port,
    output reg  [             1:0] exchange_write_index,
    output reg  [      WORD_W-1:0] exchange_write_data,
    output wire [ 3*NUM_PORTS-1:0] exchange_valid,

    // Completed exchanges for the calculator
    output wire [   NUM_PORTS-1:0] done_pend,
    input  wire                    done_take,
    input  wire [PORT_INDEX_W-1:0] done_take_port,

    // Published results
    input wire [           NUM_PORTS-1:0] delay_valid,
    input wire [           NUM_PORTS-1:0] nrr_valid,
    input wire [NUM_PORTS*`ATW_IVL_W-1:0] delay_value,

    output wire [        NUM_PORTS-1:0] as_capable,
    output wire [     NUM_PORTS*24-1:0] port_health,
    output wire [NUM_PORTS*NUM_CNT-1:0] count_inc,
    output wire                         irq_as_capable,
    output wire                         irq_multi_resp
);

    localparam NP = NUM_PORTS;
    localparam EW = `ATW_EPOCH_W;
    localparam QW = `ATW_TXREQ_W;
    localparam TW = `ATW_TS_W;
    localparam WW = `ATW_WTS_W;
    localparam IW = `ATW_IVL_W;
    localparam IDW = `ATW_PORTID_W;
    localparam CW = 48;

    // Counters
    localparam CNT_TX_REQ = 0;
    localparam CNT_RX_RESP = 1;
    localparam CNT_RX_RESP_FU = 2;
    localparam CNT_LOST = 3;
    localparam CNT_MULTI_RESP = 4;

    // Cycle counter for the deadlines
    reg  [            31:0] now_reg;

    // Exchange per port
    reg  [          NP-1:0] ex_open_reg;
    reg  [          NP-1:0] ex_open_next;
    reg  [          NP-1:0] ex_done_reg;
    reg  [          NP-1:0] ex_done_next;
    reg  [          NP-1:0] have_t1_reg;
    reg  [          NP-1:0] have_t1_next;
    reg  [          NP-1:0] have_resp_reg;
    reg  [          NP-1:0] have_resp_next;
    reg  [          NP-1:0] have_fu_reg;
    reg  [          NP-1:0] have_fu_next;
    reg  [          NP-1:0] two_step_reg;
    reg  [          NP-1:0] two_step_next;
    reg  [          NP-1:0] pend_reg;
    reg  [          NP-1:0] pend_next;
    reg  [            15:0] ex_seq_reg      [0:NP-1];
    reg  [            15:0] ex_seq_next     [0:NP-1];
    reg  [             3:0] ex_slot_reg     [0:NP-1];
    reg  [             3:0] ex_slot_next    [0:NP-1];
    reg  [         IDW-1:0] resp_id_reg     [0:NP-1];
    reg  [         IDW-1:0] resp_id_next    [0:NP-1];

    // Health per port
    reg  [             7:0] lost_reg        [0:NP-1];
    reg  [             7:0] lost_next       [0:NP-1];
    reg  [             7:0] multi_reg       [0:NP-1];
    reg  [             7:0] multi_next      [0:NP-1];
    reg  [          NP-1:0] blocked_reg;
    reg  [          NP-1:0] blocked_next;
    reg  [          NP-1:0] paused_reg;
    reg  [          NP-1:0] paused_next;
    reg  [          NP-1:0] capable_reg;
    reg  [          NP-1:0] capable_next;

    // Deadlines per port
    reg  [            31:0] req_at_reg      [0:NP-1];
    reg  [            31:0] req_at_next     [0:NP-1];
    reg  [            31:0] req_at_value    [0:NP-1];
    reg                     restart_reg;
    reg  [            31:0] timeout_at_reg  [0:NP-1];
    reg  [            31:0] timeout_at_next [0:NP-1];
    reg  [            31:0] pause_at_reg    [0:NP-1];
    reg  [            31:0] pause_at_next   [0:NP-1];
    wire [       NP*32-1:0] req_grid_next;

    // Pdelay_Req request per port
    reg  [          NP-1:0] req_valid_reg;
    reg  [          NP-1:0] req_valid_next;
    reg  [          EW-1:0] req_epoch_reg   [0:NP-1];
    reg  [          EW-1:0] req_epoch_next  [0:NP-1];
    reg  [             7:0] req_log_reg     [0:NP-1];
    reg  [             7:0] req_log_next    [0:NP-1];

    // Events
    reg  [  NP*NUM_CNT-1:0] count_reg;
    reg  [  NP*NUM_CNT-1:0] count_next;
    reg                     irq_capable_reg;
    reg                     irq_multi_reg;
    reg                     irq_multi_next;

    // Accepted Pdelay_Resp and Pdelay_Resp_Follow_Up
    reg                     resp_take;
    reg                     fu_take;

    // Timer scan
    reg  [          NP-1:0] rst_seen_reg;
    reg  [          NP-1:0] timeout_due;
    reg  [          NP-1:0] pause_due;
    reg  [          NP-1:0] req_due;
    wire [          NP-1:0] timer_due;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [          NP-1:0] timer_grant;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [PORT_INDEX_W-1:0] timer_port;
    wire                    timer_any;
    wire                    timer_take;

    function automatic [7:0] count_up;
        input [7:0] value;
        begin
            count_up = value + {7'd0, ~&value};
        end
    endfunction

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

    // Restart the request timers in the cycle after a write of the interval
    // or enable. The flag reads every request deadline as now_reg, the value
    // the write would have stored, and keeps the register decode off the
    // deadline logic.
    always @(*) begin : deadline_restart
        integer p;

        for (p = 0; p < NP; p = p + 1) begin
            req_at_value[p] = restart_reg ? now_reg : req_at_reg[p];
        end
    end

    // Scan the deadlines of every port
    always @(*) begin : timer_scan
        integer p;

        for (p = 0; p < NP; p = p + 1) begin
            // Hold the timers of a port in reset, or they would fire every
            // cycle. The reset is taken from the cycle before, so port_rst
            // never reaches the front end's grant, and a take in the first
            // cycle of a reset changes nothing.
            timeout_due[p] = !rst_seen_reg[p] && ex_open_reg[p] && due(now_reg, timeout_at_reg[p]);
            pause_due[p] = !rst_seen_reg[p] && paused_reg[p] && due(now_reg, pause_at_reg[p]);

            // Hold a new request while the last exchange waits for the calculator
            req_due[p] = !rst_seen_reg[p] && cfg_enable && !paused_reg[p] && !pend_reg[p] &&
                (restart_reg || due(now_reg, req_at_reg[p]));
        end
    end

    assign timer_due  = timeout_due | pause_due | req_due;
    assign timer_req  = timer_any;
    assign timer_take = timer_item && timer_any;

    atw_rr_arb #(
        .N      (NP),
        .INDEX_W(PORT_INDEX_W)
    ) u_timer_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (timer_due),
        .advance    (timer_take),
        .grant      (timer_grant),
        .grant_index(timer_port),
        .grant_valid(timer_any)
    );

    // Match the record of a Pdelay_Req
    always @(*) begin : record_match
        integer p;

        for (p = 0; p < NP; p = p + 1) begin
            rec_hit[p] = rec_take && (item_port == p[PORT_INDEX_W-1:0]) && rec_live && rec_is_req
                && ex_open_reg[p] && !have_t1_reg[p] && (rec_slot == ex_slot_reg[p])
                && (rec_seq == ex_seq_reg[p]);
        end
    end

    // Next state of every port
    always @(*) begin : port_next
        integer p;
        reg     item_here;
        reg     timer_here;
        reg     complete;
        reg     id_match;

        count_next     = {NP * NUM_CNT{1'b0}};
        irq_multi_next = 1'b0;
        resp_take      = 1'b0;
        fu_take        = 1'b0;
        ex_open_next   = ex_open_reg;
        ex_done_next   = ex_done_reg;
        have_t1_next   = have_t1_reg;
        have_resp_next = have_resp_reg;
        have_fu_next   = have_fu_reg;
        two_step_next  = two_step_reg;
        pend_next      = pend_reg;
        blocked_next   = blocked_reg;
        paused_next    = paused_reg;
        req_valid_next = req_valid_reg;

        for (p = 0; p < NP; p = p + 1) begin
            ex_seq_next[p]     = ex_seq_reg[p];
            ex_slot_next[p]    = ex_slot_reg[p];
            resp_id_next[p]    = resp_id_reg[p];
            lost_next[p]       = lost_reg[p];
            multi_next[p]      = multi_reg[p];
            req_at_next[p]     = req_at_value[p];
            timeout_at_next[p] = timeout_at_reg[p];
            pause_at_next[p]   = pause_at_reg[p];
            req_epoch_next[p]  = req_epoch_reg[p];
            req_log_next[p]    = req_log_reg[p];

            item_here          = (item_port == p[PORT_INDEX_W-1:0]);
            timer_here         = timer_take && (timer_port == p[PORT_INDEX_W-1:0]) && !port_rst[p];
            complete           = 1'b0;
            id_match           = (desc_seq == ex_seq_reg[p]) && desc_own_id;

            // Drop the request once taken
            if (req_valid_reg[p] && m_req_ready[p]) begin
                req_valid_next[p]                = 1'b0;
                count_next[p*NUM_CNT+CNT_TX_REQ] = 1'b1;
            end

            // Take t1 from the record
            if (rec_hit[p]) begin
                have_t1_next[p] = 1'b1;
                complete        = have_resp_reg[p] && have_fu_reg[p];
            end

            // Descriptor
            if (desc_take && item_here) begin
                case (desc_type)
                    `ATW_MSG_PDELAY_RESP: begin
                        count_next[p*NUM_CNT+CNT_RX_RESP] = 1'b1;
                        if ((ex_open_reg[p] || ex_done_reg[p]) && id_match && have_resp_reg[p]) begin
                            // Abandon an exchange that a second responder answered
                            ex_open_next[p]                      = 1'b0;
                            ex_done_next[p]                      = 1'b0;
                            multi_next[p]                        = count_up(multi_reg[p]);
                            count_next[p*NUM_CNT+CNT_MULTI_RESP] = 1'b1;
                            irq_multi_next                       = 1'b1;
                            if (count_up(multi_reg[p]) >= cfg_multi_limit) begin
                                blocked_next[p]  = 1'b1;
                                paused_next[p]   = 1'b1;
                                pause_at_next[p] = now_reg + cfg_pause;
                            end
                        end else if (ex_open_reg[p] && id_match) begin
                            resp_take         = 1'b1;
                            have_resp_next[p] = 1'b1;
                            resp_id_next[p]   = desc_src_id;
                            two_step_next[p]  = desc_two_step;
                            if (!desc_two_step) begin
                                have_fu_next[p] = 1'b1;
                                complete        = have_t1_reg[p];
                            end
                        end
                    end

                    `ATW_MSG_PDELAY_RFU: begin
                        count_next[p*NUM_CNT+CNT_RX_RESP_FU] = 1'b1;
                        if (ex_open_reg[p] && id_match && have_resp_reg[p] && two_step_reg[p]
                            && !have_fu_reg[p] && (desc_src_id == resp_id_reg[p])) begin
                            fu_take         = 1'b1;
                            have_fu_next[p] = 1'b1;
                            complete        = have_t1_reg[p];
                        end
                    end

                    default: begin
                    end
                endcase
            end

            // Timer event
            if (timer_here) begin
                if (timeout_due[p]) begin
                    ex_open_next[p]                = 1'b0;
                    ex_done_next[p]                = 1'b0;
                    lost_next[p]                   = count_up(lost_reg[p]);
                    count_next[p*NUM_CNT+CNT_LOST] = 1'b1;
                end else if (pause_due[p]) begin
                    paused_next[p] = 1'b0;
                    multi_next[p]  = 8'd0;
                    req_at_next[p] = now_reg;
                end else begin
                    req_at_next[p] = req_grid_next[p*32+:32];
                    if (!req_valid_reg[p]) begin
                        ex_open_next[p]    = 1'b1;
                        ex_done_next[p]    = 1'b0;
                        have_t1_next[p]    = 1'b0;
                        have_resp_next[p]  = 1'b0;
                        have_fu_next[p]    = 1'b0;
                        ex_seq_next[p]     = ex_seq_reg[p] + 16'd1;
                        ex_slot_next[p]    = ex_slot_reg[p] + 4'd1;
                        timeout_at_next[p] = now_reg + cfg_timeout;
                        req_epoch_next[p]  = port_epoch[p*EW+:EW];
                        req_log_next[p]    = cfg_log_interval;
                        req_valid_next[p]  = 1'b1;
                    end
                end
            end

            // Hand a completed exchange to the calculator
            if (complete) begin
                ex_open_next[p] = 1'b0;
                ex_done_next[p] = 1'b1;
                pend_next[p]    = 1'b1;
                lost_next[p]    = 8'd0;
                multi_next[p]   = 8'd0;
                if (!paused_reg[p]) begin
                    blocked_next[p] = 1'b0;
                end
            end
            if (done_take && (done_take_port == p[PORT_INDEX_W-1:0])) begin
                pend_next[p] = 1'b0;
            end

            // Withdraw a request not yet taken when ENABLE is cleared, with the
            // cycle of the write, so none is taken while ENABLE is clear. The
            // withdrawn request was never sent and gives back its sequenceId
            // and slot.
            if (disable_write || !cfg_enable) begin
                ex_open_next[p] = 1'b0;
                if (req_valid_next[p]) begin
                    req_valid_next[p] = 1'b0;
                    ex_seq_next[p]    = ex_seq_next[p] - 16'd1;
                    ex_slot_next[p]   = ex_slot_next[p] - 4'd1;
                end
            end

            // Clear a port held in reset
            if (port_rst[p]) begin
                ex_open_next[p]   = 1'b0;
                ex_done_next[p]   = 1'b0;
                have_t1_next[p]   = 1'b0;
                have_resp_next[p] = 1'b0;
                have_fu_next[p]   = 1'b0;
                pend_next[p]      = 1'b0;
                lost_next[p]      = 8'd0;
                multi_next[p]     = 8'd0;
                blocked_next[p]   = 1'b0;
                paused_next[p]    = 1'b0;
                req_valid_next[p] = 1'b0;
                req_at_next[p]    = now_reg + 32'd1;
            end
        end
    end

    // Write the times of an item into the exchange record of its port. The
    // words of an exchange are written only while it is open, so they never
    // change while the calculator reads them.
    always @(*) begin
        exchange_write       = 1'b0;
        exchange_write_index = 2'd0;
        exchange_write_data  = {WORD_W{1'b0}};

        if (|rec_hit) begin
            exchange_write              = 1'b1;
            exchange_write_data[TW-1:0] = rec_ts;
        end

        if (resp_take) begin
            exchange_write                  = 1'b1;
            exchange_write_index            = 2'd1;
            exchange_write_data[TW+WW+CW:0] = {desc_two_step, desc_corr, desc_body_ts, desc_ts};
        end

        if (fu_take) begin
            exchange_write                 = 1'b1;
            exchange_write_index           = 2'd2;
            exchange_write_data[WW+CW-1:0] = {desc_corr, desc_body_ts};
        end
    end

    assign exchange_write_port = item_port;

    // Decide asCapable
    always @(*) begin : capable_decide
        integer p;

        for (p = 0; p < NP; p = p + 1) begin
            capable_next[p] = cfg_enable && delay_valid[p] && nrr_valid[p] && !blocked_reg[p]
                && !port_rst[p] && (lost_reg[p] < cfg_allowed_lost)
                && ($signed(delay_value[p*IW+:IW]) <= $signed({16'd0, cfg_delay_thresh, 16'd0}));
        end
    end

    // Control registers
    always @(posedge clk) begin : control_registers
        integer p;

        if (!rst_n) begin
            now_reg         <= 32'd0;
            ex_open_reg     <= {NP{1'b0}};
            ex_done_reg     <= {NP{1'b0}};
            have_t1_reg     <= {NP{1'b0}};
            have_resp_reg   <= {NP{1'b0}};
            have_fu_reg     <= {NP{1'b0}};
            two_step_reg    <= {NP{1'b0}};
            pend_reg        <= {NP{1'b0}};
            blocked_reg     <= {NP{1'b0}};
            paused_reg      <= {NP{1'b0}};
            capable_reg     <= {NP{1'b0}};
            rst_seen_reg    <= {NP{1'b1}};
            req_valid_reg   <= {NP{1'b0}};
            count_reg       <= {NP * NUM_CNT{1'b0}};
            irq_capable_reg <= 1'b0;
            irq_multi_reg   <= 1'b0;
            restart_reg     <= 1'b0;
            for (p = 0; p < NP; p = p + 1) begin
                ex_seq_reg[p]     <= 16'd0;
                ex_slot_reg[p]    <= 4'd0;
                lost_reg[p]       <= 8'd0;
                multi_reg[p]      <= 8'd0;
                req_at_reg[p]     <= 32'd1;
                timeout_at_reg[p] <= 32'd0;
                pause_at_reg[p]   <= 32'd0;
            end
        end else begin
            now_reg         <= now_reg + 32'd1;
            ex_open_reg     <= ex_open_next;
            ex_done_reg     <= ex_done_next;
            have_t1_reg     <= have_t1_next;
            have_resp_reg   <= have_resp_next;
            have_fu_reg     <= have_fu_next;
            two_step_reg    <= two_step_next;
            pend_reg        <= pend_next;
            blocked_reg     <= blocked_next;
            paused_reg      <= paused_next;
            capable_reg     <= capable_next;
            rst_seen_reg    <= port_rst;
            req_valid_reg   <= req_valid_next;
            count_reg       <= count_next;
            irq_capable_reg <= capable_reg != capable_next;
            irq_multi_reg   <= irq_multi_next;
            restart_reg     <= interval_write;
            for (p = 0; p < NP; p = p + 1) begin
                ex_seq_reg[p]     <= ex_seq_next[p];
                ex_slot_reg[p]    <= ex_slot_next[p];
                lost_reg[p]       <= lost_next[p];
                multi_reg[p]      <= multi_next[p];
                req_at_reg[p]     <= req_at_next[p];
                timeout_at_reg[p] <= timeout_at_next[p];
                pause_at_reg[p]   <= pause_at_next[p];
            end
        end
    end

    // Datapath without reset
    always @(posedge clk) begin : datapath_registers
        integer p;

        for (p = 0; p < NP; p = p + 1) begin
            resp_id_reg[p]   <= resp_id_next[p];
            req_epoch_reg[p] <= req_epoch_next[p];
            req_log_reg[p]   <= req_log_next[p];
        end
    end

    genvar g;
    generate
        for (g = 0; g < NP; g = g + 1) begin : g_port
            // Step the request grid
            atw_interval_step u_req_step (
                .now          (now_reg),
                .deadline     (req_at_value[g]),
                .interval     (cfg_interval),
                .deadline_next(req_grid_next[g*32+:32])
            );

            // Build the Pdelay_Req request
            atw_pdelay_txreq u_req_word (
                .msg_type    (`ATW_MSG_PDELAY_REQ),
                .slot        (ex_slot_reg[g]),
                .seq         (ex_seq_reg[g]),
                .flags       (16'd0),
                .log_interval(req_log_reg[g]),
                .epoch       (req_epoch_reg[g]),
                .has_body    (1'b0),
                .one_step    (1'b0),
                .ref_ts      ({TW{1'b0}}),
                .word        (m_req_data[g*QW+:QW])
            );

            // A one-step exchange has no Pdelay_Resp_Follow_Up word
            assign exchange_valid[g*3+:3] = {
                have_fu_reg[g] && two_step_reg[g], have_resp_reg[g], have_t1_reg[g]
            };
            assign port_health[g*24+:24] = {
                multi_reg[g], lost_reg[g], 3'd0, paused_reg[g], blocked_reg[g], 3'd0
            };
        end
    endgenerate

    assign m_req_valid    = req_valid_reg;
    assign done_pend      = pend_reg;
    assign as_capable     = capable_reg;
    assign count_inc      = count_reg;
    assign irq_as_capable = irq_capable_reg;
    assign irq_multi_resp = irq_multi_reg;

endmodule
