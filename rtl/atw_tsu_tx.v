// TSU egress capture

`include "atw_defs.vh"

module atw_tsu_tx #(
    parameter NUM_DOMAINS = 4,
    parameter ADJ_W       = 40
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                port_rst,
    input  wire                                port_speed,
    input  wire [                        31:0] tx_lat_1g,
    input  wire [                        31:0] tx_lat_100m,
    // verilator lint_off UNUSEDSIGNAL
    // Fraction bits below 2^-16 ns are dropped by the timestamp format
    input  wire [             `ATW_TIME_W-1:0] local_time,
    input  wire [ NUM_DOMAINS*`ATW_TIME_W-1:0] dom_time,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0] dom_step_epoch,
    input  wire                                tx_sof,
    input  wire [              `ATW_DOM_W-1:0] tx_dom,
    input  wire                                tx_rec_req,
    input  wire                                tx_sw_req,
    input  wire                                tx_phase_valid,
    input  wire [            `ATW_PHASE_W-1:0] tx_phase,
    output wire                                add_dom_valid,
    output wire                                add_local_valid,
    output wire [               `ATW_TS_W-1:0] add_dom_ts,
    output wire [               `ATW_TS_W-1:0] add_local_ts,
    output wire [                   ADJ_W-1:0] add_adjust,
    input  wire                                add_dom_grant,
    input  wire                                add_local_grant,
    input  wire                                sum_dom_valid,
    input  wire                                sum_local_valid,
    input  wire [               `ATW_TS_W-1:0] sum_ts,
    output wire                                dom_valid,
    output wire                                done_valid,
    output wire                                done_late,
    output wire                                done_rec_req,
    output wire                                done_sw_req,
    output wire [            `ATW_EPOCH_W-1:0] done_step_epoch,
    output wire [               `ATW_TS_W-1:0] done_ts_local,
    output wire [               `ATW_TS_W-1:0] done_ts_dom
);

    localparam TW = `ATW_TIME_W;
    localparam SW = `ATW_TS_W;
    localparam EW = `ATW_EPOCH_W;
    localparam WINDOW = 3;

    reg [SW-1:0] local_reg;
    reg [SW-1:0] dom_reg;
    reg [EW-1:0] epoch_reg;
    reg [31:0] lat_reg;
    reg rec_req_reg;
    reg sw_req_reg;
    reg [`ATW_PHASE_W-1:0] phase_reg;
    reg phase_seen_reg;
    reg [1:0] window_reg;
    reg open_reg;

    reg dom_req_reg;
    reg local_req_reg;
    reg signed [ADJ_W-1:0] adjust_reg;
    reg late_reg;
    reg [1:0] dom_wait_reg;
    reg [1:0] local_wait_reg;
    reg [SW-1:0] dom_out_reg;
    reg [SW-1:0] sel_dom;
    reg [EW-1:0] sel_epoch;

    wire phase_now = tx_phase_valid && (tx_sof || (open_reg && !phase_seen_reg));
    wire window_end = tx_sof ? 1'b0 : (open_reg && window_reg == WINDOW[1:0]);
    wire [`ATW_PHASE_W-1:0] final_phase = phase_now ? tx_phase : phase_reg;
    wire final_seen = phase_now || phase_seen_reg;
    wire [`ATW_PHASE_W-1:0] used_phase = final_seen ? final_phase : {`ATW_PHASE_W{1'b0}};
    wire [ADJ_W-1:0] phase_term;
    integer d;

    // Select the frame's domain
    always @(*) begin
        sel_dom   = dom_time[TW-1-:SW];
        sel_epoch = dom_step_epoch[0+:EW];
        for (d = 1; d < NUM_DOMAINS; d = d + 1) begin
            if (tx_dom == d[`ATW_DOM_W-1:0]) begin
                sel_dom   = dom_time[d*TW+TW-1-:SW];
                sel_epoch = dom_step_epoch[d*EW+:EW];
            end
        end
    end

    // Capture at the accepted sof
    always @(posedge clk) begin
        if (!rst_n) begin
            local_reg   <= {SW{1'b0}};
            dom_reg     <= {SW{1'b0}};
            epoch_reg   <= {EW{1'b0}};
            lat_reg     <= 32'd0;
            rec_req_reg <= 1'b0;
            sw_req_reg  <= 1'b0;
        end else if (tx_sof) begin
            local_reg   <= local_time[TW-1-:SW];
            dom_reg     <= sel_dom;
            epoch_reg   <= sel_epoch;
            lat_reg     <= (port_speed == `ATW_SPEED_1G) ? tx_lat_1g : tx_lat_100m;
            rec_req_reg <= tx_rec_req;
            sw_req_reg  <= tx_sw_req;
        end
    end

    // Wait up to three cycles for the phase
    always @(posedge clk) begin
        if (!rst_n || port_rst) begin
            open_reg       <= 1'b0;
            window_reg     <= 2'd0;
            phase_seen_reg <= 1'b0;
            phase_reg      <= {`ATW_PHASE_W{1'b0}};
        end else if (tx_sof) begin
            open_reg       <= 1'b1;
            window_reg     <= 2'd1;
            phase_seen_reg <= tx_phase_valid;
            phase_reg      <= tx_phase;
        end else if (open_reg) begin
            window_reg <= window_reg + 1'b1;
            if (phase_now) begin
                phase_seen_reg <= 1'b1;
                phase_reg      <= tx_phase;
            end
            if (window_end) begin
                open_reg <= 1'b0;
            end
        end
    end

    // Form latency plus phase x 0.78125 ns
    assign phase_term = ({{(ADJ_W-4){1'b0}}, used_phase} << 15) +
                        ({{(ADJ_W-4){1'b0}}, used_phase} << 14) +
                        ({{(ADJ_W-4){1'b0}}, used_phase} << 11);

    // Request the domain time first, the editor waits for it. A new sof
    // drops the sums of the frame before.
    always @(posedge clk) begin
        if (!rst_n || port_rst || tx_sof) begin
            dom_req_reg   <= 1'b0;
            local_req_reg <= 1'b0;
        end else begin
            if (window_end) begin
                dom_req_reg <= 1'b1;
            end else if (add_dom_grant) begin
                dom_req_reg <= 1'b0;
            end
            if (add_dom_grant) begin
                local_req_reg <= 1'b1;
            end else if (add_local_grant) begin
                local_req_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            adjust_reg <= {ADJ_W{1'b0}};
            late_reg   <= 1'b0;
        end else if (window_end) begin
            adjust_reg <= {{(ADJ_W - 32) {1'b0}}, lat_reg} + phase_term;
            late_reg   <= !final_seen;
        end
    end

    assign add_dom_valid   = dom_req_reg;
    assign add_local_valid = local_req_reg;
    assign add_dom_ts      = dom_reg;
    assign add_local_ts    = local_reg;
    assign add_adjust      = adjust_reg;

    // Follow both sums through the adder
    always @(posedge clk) begin
        if (!rst_n || port_rst || tx_sof) begin
            dom_wait_reg   <= 2'd0;
            local_wait_reg <= 2'd0;
        end else begin
            dom_wait_reg   <= {dom_wait_reg[0], add_dom_grant};
            local_wait_reg <= {local_wait_reg[0], add_local_grant};
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            dom_out_reg <= {SW{1'b0}};
        end else if (sum_dom_valid) begin
            dom_out_reg <= sum_ts;
        end
    end

    assign dom_valid       = dom_wait_reg[1] && sum_dom_valid;
    assign done_valid      = local_wait_reg[1] && sum_local_valid;
    assign done_late       = late_reg;
    assign done_rec_req    = rec_req_reg;
    assign done_sw_req     = sw_req_reg;
    assign done_step_epoch = epoch_reg;
    assign done_ts_local   = sum_ts;
    assign done_ts_dom     = dom_out_reg;

endmodule
