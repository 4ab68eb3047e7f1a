// TSU ingress capture

`include "atw_defs.vh"

module atw_tsu_rx #(
    parameter NUM_DOMAINS = 4,
    parameter ADJ_W       = 40
) (
    input  wire                                       clk,
    input  wire                                       rst_n,
    input  wire                                       port_speed,
    input  wire        [                        31:0] rx_lat_1g,
    input  wire        [                        31:0] rx_lat_100m,
    input  wire signed [                        31:0] asymmetry,
    // verilator lint_off UNUSEDSIGNAL
    // Fraction bits below 2^-16 ns are dropped by the timestamp format
    input  wire        [             `ATW_TIME_W-1:0] local_time,
    input  wire        [ NUM_DOMAINS*`ATW_TIME_W-1:0] dom_time,
    // verilator lint_on UNUSEDSIGNAL
    input  wire        [NUM_DOMAINS*`ATW_EPOCH_W-1:0] dom_step_epoch,
    input  wire                                       rx_sof,
    input  wire        [            `ATW_PHASE_W-1:0] rx_phase,
    input  wire                                       rx_meta_valid,
    input  wire        [                         3:0] rx_meta_type,
    input  wire        [              `ATW_DOM_W-1:0] rx_meta_dom,
    output wire                                       add_sof_valid,
    output wire                                       add_local_valid,
    output wire                                       add_dom_valid,
    output wire        [               `ATW_TS_W-1:0] add_sof_ts,
    output wire        [               `ATW_TS_W-1:0] add_local_ts,
    output wire        [               `ATW_TS_W-1:0] add_dom_ts,
    output wire        [                   ADJ_W-1:0] add_sof_adjust,
    output wire        [                   ADJ_W-1:0] add_msg_adjust,
    input  wire                                       add_sof_grant,
    input  wire                                       add_local_grant,
    input  wire                                       add_dom_grant,
    input  wire                                       sum_sof_valid,
    input  wire                                       sum_local_valid,
    input  wire                                       sum_dom_valid,
    input  wire        [               `ATW_TS_W-1:0] sum_ts,
    output wire                                       rx_ts_valid,
    output wire        [               `ATW_TS_W-1:0] rx_ts_local,
    output wire        [               `ATW_TS_W-1:0] rx_ts_dom,
    output wire        [            `ATW_EPOCH_W-1:0] rx_ts_step_epoch,
    output wire        [               `ATW_TS_W-1:0] rx_sof_ts
);

    localparam TW = `ATW_TIME_W;
    localparam SW = `ATW_TS_W;
    localparam EW = `ATW_EPOCH_W;
    localparam LOAD_AGE = 5;

    // Capture at sof, held for the message
    reg         [            SW-1:0] cap_local_reg;
    reg         [NUM_DOMAINS*SW-1:0] cap_dom_reg;
    reg         [NUM_DOMAINS*EW-1:0] cap_epoch_reg;
    reg signed  [         ADJ_W-1:0] cap_adjust_reg;

    // Captures of the two sofs before the latest
    reg         [          2*SW-1:0] older_local_reg;
    reg         [       2*ADJ_W-1:0] older_adjust_reg;

    // LocalClock sums for MAC RX
    reg         [               1:0] sof_wait_reg;
    reg         [               1:0] sof_wait_next;
    reg         [            SW-1:0] sof_local;
    reg         [         ADJ_W-1:0] sof_adjust;
    reg         [      LOAD_AGE-1:0] sof_age_reg;
    reg         [            SW-1:0] sof_sum_reg;
    reg         [            SW-1:0] sof_later_reg;
    reg         [               1:0] sof_held_reg;
    reg         [               1:0] sof_held_next;
    wire                             sof_load;
    wire                             sof_quiet;
    wire                             sof_bypass;
    wire                             sof_push;
    wire                             sof_first_free;

    // Message sums
    reg                              local_req_reg;
    reg                              dom_req_reg;
    reg         [            SW-1:0] msg_local_reg;
    reg         [            SW-1:0] msg_dom_reg;
    reg signed  [         ADJ_W-1:0] msg_adjust_reg;
    reg         [            EW-1:0] msg_epoch_reg;
    reg         [               1:0] dom_wait_reg;
    reg         [            SW-1:0] local_out_reg;

    reg         [NUM_DOMAINS*SW-1:0] dom_ts;
    reg         [            SW-1:0] sel_dom;
    reg         [            EW-1:0] sel_epoch;
    wire        [              31:0] lat;
    wire        [         ADJ_W-1:0] phase_term;
    wire signed [         ADJ_W-1:0] asym_ext;
    integer                          d;

    // Truncate every clock to the timestamp format
    always @(*) begin
        for (d = 0; d < NUM_DOMAINS; d = d + 1) begin
            dom_ts[d*SW+:SW] = dom_time[d*TW+TW-1-:SW];
        end
    end

    // Form latency plus phase x 0.78125 ns at sof, negated for ingress
    assign lat = (port_speed == `ATW_SPEED_1G) ? rx_lat_1g : rx_lat_100m;
    assign phase_term = ({{(ADJ_W-4){1'b0}}, rx_phase} << 15) +
                        ({{(ADJ_W-4){1'b0}}, rx_phase} << 14) +
                        ({{(ADJ_W-4){1'b0}}, rx_phase} << 11);
    assign asym_ext = {{(ADJ_W - 32) {asymmetry[31]}}, asymmetry};

    always @(posedge clk) begin
        if (!rst_n) begin
            cap_local_reg  <= {SW{1'b0}};
            cap_dom_reg    <= {(NUM_DOMAINS * SW) {1'b0}};
            cap_epoch_reg  <= {(NUM_DOMAINS * EW) {1'b0}};
            cap_adjust_reg <= {ADJ_W{1'b0}};
        end else if (rx_sof) begin
            cap_local_reg  <= local_time[TW-1-:SW];
            cap_dom_reg    <= dom_ts;
            cap_epoch_reg  <= dom_step_epoch;
            cap_adjust_reg <= -({{(ADJ_W - 32) {1'b0}}, lat} + phase_term);
        end
    end

    // Shift the earlier captures. An entry is read only after the sofs since
    // reset have filled it, so these registers have no reset.
    always @(posedge clk) begin
        if (rx_sof) begin
            older_local_reg  <= {older_local_reg[0+:SW], cap_local_reg};
            older_adjust_reg <= {older_adjust_reg[0+:ADJ_W], cap_adjust_reg};
        end
    end

    // Age the sofs for the MAC RX load
    always @(posedge clk) begin
        if (!rst_n) begin
            sof_age_reg <= {LOAD_AGE{1'b0}};
        end else begin
            sof_age_reg <= {sof_age_reg[LOAD_AGE-2:0], rx_sof};
        end
    end

    assign sof_load  = sof_age_reg[LOAD_AGE-1];
    assign sof_quiet = (sof_age_reg == {LOAD_AGE{1'b0}});

    // Count the sofs waiting for the adder. The egress sums hold a sof for at
    // most two cycles, so the waiting sofs are the latest three at most. With
    // no sof in the last LOAD_AGE cycles nothing can be due, so clear what a
    // sof burst that overran the adder left, and the next sof gets its own sum.
    always @(*) begin
        sof_wait_next = sof_wait_reg - {1'b0, add_sof_grant};
        if (sof_quiet) begin
            sof_wait_next = 2'd0;
        end
        if (rx_sof && sof_wait_next != 2'd3) begin
            sof_wait_next = sof_wait_next + 2'd1;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            sof_wait_reg <= 2'd0;
        end else begin
            sof_wait_reg <= sof_wait_next;
        end
    end

    // Offer the oldest waiting capture
    always @(*) begin
        case (sof_wait_reg)
            2'd2: begin
                sof_local  = older_local_reg[0+:SW];
                sof_adjust = older_adjust_reg[0+:ADJ_W];
            end
            2'd3: begin
                sof_local  = older_local_reg[SW+:SW];
                sof_adjust = older_adjust_reg[ADJ_W+:ADJ_W];
            end
            default: begin
                sof_local  = cap_local_reg;
                sof_adjust = cap_adjust_reg;
            end
        endcase
    end

    assign add_sof_valid  = (sof_wait_reg != 2'd0);
    assign add_sof_ts     = sof_local;
    assign add_sof_adjust = sof_adjust;

    // Hold the sums until MAC RX loads them. A sum leaves 3 to 5 cycles after
    // its sof, so two can be held, and one that leaves in its load cycle goes
    // straight on.
    assign sof_bypass     = sum_sof_valid && !sof_held_reg[0];
    assign sof_push       = sum_sof_valid && !(sof_load && !sof_held_reg[0]);
    assign rx_sof_ts      = sof_bypass ? sum_ts : sof_sum_reg;

    // The first entry is free once its sum is loaded and none is behind it
    assign sof_first_free = sof_load ? !sof_held_reg[1] : !sof_held_reg[0];

    always @(*) begin
        sof_held_next = sof_held_reg;
        if (sof_load) begin
            sof_held_next = {1'b0, sof_held_reg[1]};
        end
        if (sof_push) begin
            sof_held_next = {sof_held_next[0], 1'b1};
        end
        if (sof_quiet) begin
            sof_held_next = 2'b00;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            sof_held_reg <= 2'b00;
            sof_sum_reg  <= {SW{1'b0}};
        end else begin
            sof_held_reg <= sof_held_next;
            if (sum_sof_valid && sof_first_free) begin
                sof_sum_reg <= sum_ts;
            end else if (sof_load && sof_held_reg[1]) begin
                sof_sum_reg <= sof_later_reg;
            end
        end
    end

    // Take every sum into the later entry, which is read only while held
    always @(posedge clk) begin
        if (sum_sof_valid) begin
            sof_later_reg <= sum_ts;
        end
    end

    // Select the message's domain
    always @(*) begin
        sel_dom   = cap_dom_reg[0+:SW];
        sel_epoch = cap_epoch_reg[0+:EW];
        for (d = 1; d < NUM_DOMAINS; d = d + 1) begin
            if (rx_meta_dom == d[`ATW_DOM_W-1:0]) begin
                sel_dom   = cap_dom_reg[d*SW+:SW];
                sel_epoch = cap_epoch_reg[d*EW+:EW];
            end
        end
    end

    // Apply asymmetry to Sync only
    always @(posedge clk) begin
        if (!rst_n) begin
            msg_local_reg  <= {SW{1'b0}};
            msg_dom_reg    <= {SW{1'b0}};
            msg_adjust_reg <= {ADJ_W{1'b0}};
            msg_epoch_reg  <= {EW{1'b0}};
        end else if (rx_meta_valid) begin
            msg_local_reg <= cap_local_reg;
            msg_dom_reg   <= sel_dom;
            msg_epoch_reg <= sel_epoch;
            if (rx_meta_type == `ATW_MSG_SYNC) begin
                msg_adjust_reg <= cap_adjust_reg - asym_ext;
            end else begin
                msg_adjust_reg <= cap_adjust_reg;
            end
        end
    end

    // Request the LocalClock sum, then the domain sum
    always @(posedge clk) begin
        if (!rst_n) begin
            local_req_reg <= 1'b0;
            dom_req_reg   <= 1'b0;
        end else begin
            if (rx_meta_valid) begin
                local_req_reg <= 1'b1;
                dom_req_reg   <= 1'b1;
            end else begin
                if (add_local_grant) begin
                    local_req_reg <= 1'b0;
                end
                if (add_dom_grant) begin
                    dom_req_reg <= 1'b0;
                end
            end
        end
    end

    assign add_local_valid = local_req_reg;
    assign add_dom_valid   = dom_req_reg;
    assign add_local_ts    = msg_local_reg;
    assign add_dom_ts      = msg_dom_reg;
    assign add_msg_adjust  = msg_adjust_reg;

    // Hold the LocalClock sum until the domain sum is out
    always @(posedge clk) begin
        if (!rst_n) begin
            local_out_reg <= {SW{1'b0}};
            dom_wait_reg  <= 2'd0;
        end else begin
            dom_wait_reg <= {dom_wait_reg[0], add_dom_grant};
            if (sum_local_valid) begin
                local_out_reg <= sum_ts;
            end
        end
    end

    assign rx_ts_valid      = dom_wait_reg[1] && sum_dom_valid;
    assign rx_ts_local      = local_out_reg;
    assign rx_ts_dom        = sum_ts;
    assign rx_ts_step_epoch = msg_epoch_reg;

endmodule
