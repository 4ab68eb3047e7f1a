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

    // Capture at sof, held for the message
    reg         [            SW-1:0] cap_local_reg;
    reg         [NUM_DOMAINS*SW-1:0] cap_dom_reg;
    reg         [NUM_DOMAINS*EW-1:0] cap_epoch_reg;
    reg signed  [         ADJ_W-1:0] cap_adjust_reg;

    // LocalClock sum for MAC RX
    reg                              sof_req_reg;
    reg         [            SW-1:0] sof_ts_reg;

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

    // Request the sof sum, which waits at most for the two egress sums
    always @(posedge clk) begin
        if (!rst_n) begin
            sof_req_reg <= 1'b0;
        end else if (rx_sof) begin
            sof_req_reg <= 1'b1;
        end else if (add_sof_grant) begin
            sof_req_reg <= 1'b0;
        end
    end

    assign add_sof_valid  = sof_req_reg;
    assign add_sof_ts     = cap_local_reg;
    assign add_sof_adjust = cap_adjust_reg;

    // MAC RX loads the timestamp 5 cycles after sof, so pass a sum on in the
    // cycle it leaves the adder
    always @(posedge clk) begin
        if (!rst_n) begin
            sof_ts_reg <= {SW{1'b0}};
        end else if (sum_sof_valid) begin
            sof_ts_reg <= sum_ts;
        end
    end

    assign rx_sof_ts = sum_sof_valid ? sum_ts : sof_ts_reg;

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
