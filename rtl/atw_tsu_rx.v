// TSU ingress capture

`include "atw_defs.vh"

module atw_tsu_rx #(
    parameter NUM_DOMAINS = 4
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
    output wire                                       rx_ts_valid,
    output wire        [               `ATW_TS_W-1:0] rx_ts_local,
    output wire        [               `ATW_TS_W-1:0] rx_ts_dom,
    output wire        [            `ATW_EPOCH_W-1:0] rx_ts_step_epoch,
    output wire        [               `ATW_TS_W-1:0] rx_sof_ts
);

    localparam ADJ_W = 40;
    localparam TW = `ATW_TIME_W;
    localparam SW = `ATW_TS_W;
    localparam EW = `ATW_EPOCH_W;

    // Capture at sof, held for the message
    reg         [            SW-1:0] cap_local_reg;
    reg         [NUM_DOMAINS*SW-1:0] cap_dom_reg;
    reg         [NUM_DOMAINS*EW-1:0] cap_epoch_reg;
    reg         [              31:0] cap_lat_reg;
    reg         [  `ATW_PHASE_W-1:0] cap_phase_reg;
    reg                              cap_valid_reg;

    // LocalClock pipeline for MAC RX
    reg         [            SW-1:0] sof_local_reg;
    reg signed  [         ADJ_W-1:0] sof_adjust_reg;
    reg                              sof_stage2_reg;
    reg         [               1:0] sof_valid_reg;
    reg         [            SW-1:0] sof_ts_reg;
    wire        [            SW-1:0] sof_sum;

    // Message pipeline
    reg         [            SW-1:0] msg_local_reg;
    reg         [            SW-1:0] msg_dom_reg;
    reg signed  [         ADJ_W-1:0] msg_adjust_reg;
    reg         [            EW-1:0] msg_epoch_reg;
    reg         [            EW-1:0] msg_epoch_d1_reg;
    reg         [            EW-1:0] msg_epoch_d2_reg;
    reg         [               2:0] msg_valid_reg;

    reg         [NUM_DOMAINS*SW-1:0] dom_ts;
    reg         [            SW-1:0] sel_dom;
    reg         [            EW-1:0] sel_epoch;
    wire        [         ADJ_W-1:0] phase_term;
    wire signed [         ADJ_W-1:0] base_adjust;
    wire signed [         ADJ_W-1:0] asym_ext;
    integer                          d;

    // Truncate every clock to the timestamp format
    always @(*) begin
        for (d = 0; d < NUM_DOMAINS; d = d + 1) begin
            dom_ts[d*SW+:SW] = dom_time[d*TW+TW-1-:SW];
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            cap_valid_reg <= 1'b0;
            cap_local_reg <= {SW{1'b0}};
            cap_dom_reg   <= {(NUM_DOMAINS * SW) {1'b0}};
            cap_epoch_reg <= {(NUM_DOMAINS * EW) {1'b0}};
            cap_lat_reg   <= 32'd0;
            cap_phase_reg <= {`ATW_PHASE_W{1'b0}};
        end else begin
            cap_valid_reg <= rx_sof;
            if (rx_sof) begin
                cap_local_reg <= local_time[TW-1-:SW];
                cap_dom_reg   <= dom_ts;
                cap_epoch_reg <= dom_step_epoch;
                cap_lat_reg   <= (port_speed == `ATW_SPEED_1G) ? rx_lat_1g : rx_lat_100m;
                cap_phase_reg <= rx_phase;
            end
        end
    end

    // Form latency plus phase x 0.78125 ns
    assign phase_term = ({{(ADJ_W-4){1'b0}}, cap_phase_reg} << 15) +
                        ({{(ADJ_W-4){1'b0}}, cap_phase_reg} << 14) +
                        ({{(ADJ_W-4){1'b0}}, cap_phase_reg} << 11);
    assign base_adjust = {{(ADJ_W - 32) {1'b0}}, cap_lat_reg} + phase_term;
    assign asym_ext = {{(ADJ_W - 32) {asymmetry[31]}}, asymmetry};

    always @(posedge clk) begin
        if (!rst_n) begin
            sof_local_reg  <= {SW{1'b0}};
            sof_adjust_reg <= {ADJ_W{1'b0}};
        end else if (cap_valid_reg) begin
            sof_local_reg  <= cap_local_reg;
            sof_adjust_reg <= base_adjust;
        end
    end

    // Subtract for the sof timestamp
    atw_tsu_add #(
        .ADJ_W(ADJ_W)
    ) u_sof_add (
        .clk      (clk),
        .in_ts    (sof_local_reg),
        .in_adjust(-sof_adjust_reg),
        .out_ts   (sof_sum)
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            sof_stage2_reg <= 1'b0;
            sof_valid_reg  <= 2'd0;
            sof_ts_reg     <= {SW{1'b0}};
        end else begin
            sof_stage2_reg <= cap_valid_reg;
            sof_valid_reg  <= {sof_valid_reg[0], sof_stage2_reg};
            if (sof_valid_reg[1]) begin
                sof_ts_reg <= sof_sum;
            end
        end
    end

    assign rx_sof_ts = sof_ts_reg;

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
            msg_valid_reg    <= 3'd0;
            msg_local_reg    <= {SW{1'b0}};
            msg_dom_reg      <= {SW{1'b0}};
            msg_adjust_reg   <= {ADJ_W{1'b0}};
            msg_epoch_reg    <= {EW{1'b0}};
            msg_epoch_d1_reg <= {EW{1'b0}};
            msg_epoch_d2_reg <= {EW{1'b0}};
        end else begin
            msg_valid_reg <= {msg_valid_reg[1:0], rx_meta_valid};
            if (rx_meta_valid) begin
                msg_local_reg <= cap_local_reg;
                msg_dom_reg   <= sel_dom;
                msg_epoch_reg <= sel_epoch;
                if (rx_meta_type == `ATW_MSG_SYNC) begin
                    msg_adjust_reg <= sof_adjust_reg + asym_ext;
                end else begin
                    msg_adjust_reg <= sof_adjust_reg;
                end
            end
            msg_epoch_d1_reg <= msg_epoch_reg;
            msg_epoch_d2_reg <= msg_epoch_d1_reg;
        end
    end

    atw_tsu_add #(
        .ADJ_W(ADJ_W)
    ) u_local_add (
        .clk      (clk),
        .in_ts    (msg_local_reg),
        .in_adjust(-msg_adjust_reg),
        .out_ts   (rx_ts_local)
    );

    atw_tsu_add #(
        .ADJ_W(ADJ_W)
    ) u_dom_add (
        .clk      (clk),
        .in_ts    (msg_dom_reg),
        .in_adjust(-msg_adjust_reg),
        .out_ts   (rx_ts_dom)
    );

    assign rx_ts_valid      = msg_valid_reg[2];
    assign rx_ts_step_epoch = msg_epoch_d2_reg;

endmodule
