// TSU egress capture

`include "atw_defs.vh"

module atw_tsu_tx #(
    parameter NUM_DOMAINS = 4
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
    output wire                                done_valid,
    output wire                                done_late,
    output wire                                done_rec_req,
    output wire                                done_sw_req,
    output wire [            `ATW_EPOCH_W-1:0] done_step_epoch,
    output wire [               `ATW_TS_W-1:0] done_ts_local,
    output wire [               `ATW_TS_W-1:0] done_ts_dom
);

    localparam ADJ_W = 40;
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

    reg add_valid_reg;
    reg signed [ADJ_W-1:0] adjust_reg;
    reg late_reg;
    reg [1:0] out_valid_reg;
    reg [1:0] out_late_reg;
    reg [1:0] out_rec_reg;
    reg [1:0] out_sw_reg;
    reg [EW-1:0] out_epoch_reg;
    reg [EW-1:0] out_epoch_d1_reg;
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

    always @(posedge clk) begin
        if (!rst_n) begin
            add_valid_reg <= 1'b0;
            adjust_reg    <= {ADJ_W{1'b0}};
            late_reg      <= 1'b0;
        end else begin
            add_valid_reg <= window_end && !port_rst;
            if (window_end) begin
                adjust_reg <= {{(ADJ_W - 32) {1'b0}}, lat_reg} + phase_term;
                late_reg   <= !final_seen;
            end
        end
    end

    atw_tsu_add #(
        .ADJ_W(ADJ_W)
    ) u_local_add (
        .clk      (clk),
        .in_ts    (local_reg),
        .in_adjust(adjust_reg),
        .out_ts   (done_ts_local)
    );

    atw_tsu_add #(
        .ADJ_W(ADJ_W)
    ) u_dom_add (
        .clk      (clk),
        .in_ts    (dom_reg),
        .in_adjust(adjust_reg),
        .out_ts   (done_ts_dom)
    );

    // Track the request through the adder
    always @(posedge clk) begin
        if (!rst_n || port_rst) begin
            out_valid_reg    <= 2'd0;
            out_late_reg     <= 2'd0;
            out_rec_reg      <= 2'd0;
            out_sw_reg       <= 2'd0;
            out_epoch_reg    <= {EW{1'b0}};
            out_epoch_d1_reg <= {EW{1'b0}};
        end else begin
            out_valid_reg    <= {out_valid_reg[0], add_valid_reg};
            out_late_reg     <= {out_late_reg[0], late_reg};
            out_rec_reg      <= {out_rec_reg[0], rec_req_reg};
            out_sw_reg       <= {out_sw_reg[0], sw_req_reg};
            out_epoch_reg    <= epoch_reg;
            out_epoch_d1_reg <= out_epoch_reg;
        end
    end

    assign done_valid      = out_valid_reg[1];
    assign done_late       = out_late_reg[1];
    assign done_rec_req    = out_rec_reg[1];
    assign done_sw_req     = out_sw_reg[1];
    assign done_step_epoch = out_epoch_d1_reg;

endmodule
