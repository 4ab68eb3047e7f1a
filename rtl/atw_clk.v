// LocalClock and domain clocks

`include "atw_defs.vh"

module atw_clk #(
    parameter NUM_DOMAINS = 4
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [NUM_DOMAINS-1:0] dom_rst,

    input  wire                       reg_valid,
    input  wire                       reg_write,
    input  wire [`ATW_REG_ADDR_W-1:0] reg_addr,
    input  wire [`ATW_REG_DATA_W-1:0] reg_wdata,
    output wire [`ATW_REG_DATA_W-1:0] reg_rdata,
    output wire                       reg_hit,

    input wire                    cmd_valid,
    input wire [  `ATW_DOM_W-1:0] cmd_dom,
    input wire [`ATW_CLKOP_W-1:0] cmd_op,
    input wire [ `ATW_TIME_W-1:0] cmd_value,

    output wire [               `ATW_TIME_W-1:0] local_time,
    output wire [   NUM_DOMAINS*`ATW_TIME_W-1:0] dom_time,
    output wire [  NUM_DOMAINS*`ATW_EPOCH_W-1:0] dom_step_epoch,
    output wire [               NUM_DOMAINS-1:0] dom_stepped,
    output wire [    NUM_DOMAINS*`ATW_SEC_W-1:0] tod_sec,
    output wire [     NUM_DOMAINS*`ATW_NS_W-1:0] tod_ns,
    output wire [NUM_DOMAINS*`ATW_TS_FRAC_W-1:0] tod_frac,
    output wire [  NUM_DOMAINS*`ATW_EPOCH_W-1:0] tod_epoch,
    output wire [                `ATW_IRQ_W-1:0] irq_event
);

    localparam ND = NUM_DOMAINS;
    localparam TW = `ATW_TIME_W;
    localparam NW = `ATW_NS_W;
    localparam FW = `ATW_FRAC_W;
    localparam DW = `ATW_REG_DATA_W;
    localparam EW = `ATW_EPOCH_W;
    localparam integer DOMAINS_INT = NUM_DOMAINS;

    localparam [NW:0] NS_PER_SEC = 31'd1000000000;
    localparam [`ATW_INC_W-1:0] INC_NOMINAL = `ATW_INC_NOMINAL;

    // LocalClock register offsets
    localparam [9:0] OFF_SNAPSHOT = 10'h000;
    localparam [9:0] OFF_LOCAL_FRAC = 10'h010;
    localparam [9:0] OFF_LOCAL_NS = 10'h014;
    localparam [9:0] OFF_LOCAL_SEC_LO = 10'h018;
    localparam [9:0] OFF_LOCAL_SEC_HI = 10'h01C;
    localparam [9:0] OFF_LOCAL_INC_NS = 10'h020;
    localparam [9:0] OFF_LOCAL_INC_FRAC = 10'h024;

    // Advance a clock value by less than 32 ns
    function [TW-1:0] clock_add;
        input [TW-1:0] value;
        input [4:0] inc_ns;
        input [FW-1:0] inc_frac;
        reg [  FW:0] frac_sum;
        reg [NW+1:0] ns_base;
        reg [NW-1:0] ns_plain;
        reg [NW-1:0] ns_plain_carry;
        reg [NW+1:0] ns_wrapped;
        reg [NW+1:0] ns_wrapped_carry;
        reg [NW-1:0] ns_stay;
        reg [NW+1:0] ns_wrap;
        begin
            // Form all four nanosecond sums beside the fraction add, so the
            // fraction carry and the wrap only select
            frac_sum         = {1'b0, value[`ATW_TIME_FRAC]} + {1'b0, inc_frac};
            ns_base          = {2'b00, value[`ATW_TIME_NS]} + {{(NW - 3) {1'b0}}, inc_ns};
            ns_plain         = ns_base[NW-1:0];
            ns_plain_carry   = ns_base[NW-1:0] + 1'b1;
            ns_wrapped       = ns_base - {1'b0, NS_PER_SEC};
            ns_wrapped_carry = ns_base - {1'b0, NS_PER_SEC} + 1'b1;
            ns_stay          = frac_sum[FW] ? ns_plain_carry : ns_plain;
            ns_wrap          = frac_sum[FW] ? ns_wrapped_carry : ns_wrapped;
            if (!ns_wrap[NW+1]) begin
                clock_add = {value[`ATW_TIME_SEC] + 1'b1, ns_wrap[NW-1:0], frac_sum[FW-1:0]};
            end else begin
                clock_add = {value[`ATW_TIME_SEC], ns_stay, frac_sum[FW-1:0]};
            end
        end
    endfunction

    reg  [   TW-1:0] local_reg;
    reg  [      4:0] local_inc_ns_reg;
    reg  [   FW-1:0] local_inc_frac_reg;
    reg  [   TW-1:0] local_snap_reg;
    reg  [   DW-1:0] rdata_reg;
    reg              hit_reg;
    reg  [   DW-1:0] local_rdata;
    reg              local_hit;
    reg  [   DW-1:0] read_data;
    reg              read_hit;

    wire [ND*DW-1:0] dom_rdata;

    // Decode the clock window
    wire             window = (reg_addr & `ATW_WIN_MASK) == `ATW_WIN_CLK;
    wire [      9:0] offset = reg_addr[9:0];
    wire             dom_area = (offset[9:8] == 2'b01) && (offset[1:0] == 2'b00);
    wire [      1:0] dom_index = offset[7:6];
    wire             access = reg_valid && window;
    wire             snapshot = access && reg_write && (offset == OFF_SNAPSHOT) && reg_wdata[0];

    // LocalClock registers
    always @(*) begin
        local_hit   = 1'b1;
        local_rdata = {DW{1'b0}};
        case (offset)
            OFF_SNAPSHOT: begin
                local_rdata = {DW{1'b0}};
            end
            OFF_LOCAL_FRAC: begin
                local_rdata = local_snap_reg[`ATW_TIME_FRAC];
            end
            OFF_LOCAL_NS: begin
                local_rdata = {{(DW - NW) {1'b0}}, local_snap_reg[`ATW_TIME_NS]};
            end
            OFF_LOCAL_SEC_LO: begin
                local_rdata = local_snap_reg[NW+FW+31:NW+FW];
            end
            OFF_LOCAL_SEC_HI: begin
                local_rdata = {16'd0, local_snap_reg[TW-1:TW-16]};
            end
            OFF_LOCAL_INC_NS: begin
                local_rdata = {27'd0, local_inc_ns_reg};
            end
            OFF_LOCAL_INC_FRAC: begin
                local_rdata = local_inc_frac_reg;
            end
            default: begin
                local_hit = 1'b0;
            end
        endcase
    end

    integer d;

    // Merge the read of the addressed block
    always @(*) begin
        read_data = local_rdata;
        read_hit  = local_hit;
        if (dom_area) begin
            read_hit  = ({30'd0, dom_index} < DOMAINS_INT);
            read_data = {DW{1'b0}};
            for (d = 0; d < ND; d = d + 1) begin
                if (dom_index == d[1:0]) begin
                    read_data = dom_rdata[d*DW+:DW];
                end
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            rdata_reg <= {DW{1'b0}};
            hit_reg   <= 1'b0;
        end else begin
            hit_reg   <= access && read_hit;
            rdata_reg <= (access && read_hit && !reg_write) ? read_data : {DW{1'b0}};
        end
    end

    assign reg_rdata = rdata_reg;
    assign reg_hit   = hit_reg;

    // Run the LocalClock
    always @(posedge clk) begin
        if (!rst_n) begin
            local_reg          <= {TW{1'b0}};
            local_inc_ns_reg   <= INC_NOMINAL[`ATW_INC_W-1:FW];
            local_inc_frac_reg <= INC_NOMINAL[FW-1:0];
            local_snap_reg     <= {TW{1'b0}};
        end else begin
            local_reg <= clock_add(local_reg, local_inc_ns_reg, local_inc_frac_reg);
            if (snapshot) begin
                local_snap_reg <= local_reg;
            end
            if (access && reg_write && offset == OFF_LOCAL_INC_NS) begin
                local_inc_ns_reg <= reg_wdata[4:0];
            end
            if (access && reg_write && offset == OFF_LOCAL_INC_FRAC) begin
                local_inc_frac_reg <= reg_wdata;
            end
        end
    end

    // Shared step and slew unit
    wire [           ND-1:0] dom_slot;
    wire [           ND-1:0] dom_in_flight;
    wire [           ND-1:0] dom_request_valid;
    wire [           ND-1:0] dom_request_load;
    wire [        ND*TW-1:0] dom_request_value;
    wire [           ND-1:0] dom_land_valid;
    wire [           TW-1:0] land_time;
    wire [           ND-1:0] dom_slew_valid;
    wire [             37:0] slew_step;
    wire [             63:0] slew_left;
    wire [           ND-1:0] dom_touch;
    wire [        ND*38-1:0] dom_inc;
    wire [ND*`ATW_INC_W-1:0] dom_base;
    wire [        ND*32-1:0] dom_rate;
    wire [        ND*64-1:0] dom_left;

    atw_clk_adj #(
        .NUM_DOMAINS(ND)
    ) u_adj (
        .clk          (clk),
        .rst_n        (rst_n),
        .dom_time     (dom_time),
        .dom_inc      (dom_inc),
        .dom_base     (dom_base),
        .dom_rate     (dom_rate),
        .dom_left     (dom_left),
        .dom_touch    (dom_touch),
        .request_valid(dom_request_valid),
        .request_load (dom_request_load),
        .request_value(dom_request_value),
        .slot         (dom_slot),
        .in_flight    (dom_in_flight),
        .land_valid   (dom_land_valid),
        .land_time    (land_time),
        .slew_valid   (dom_slew_valid),
        .slew_step    (slew_step),
        .slew_left    (slew_left)
    );

    // Domain clocks, a domain in reset takes no servo command
    genvar g;
    generate
        for (g = 0; g < ND; g = g + 1) begin : g_dom
            atw_clk_dom u_dom (
                .clk          (clk),
                .rst_n        (rst_n),
                .reg_select   (access && dom_area && (dom_index == g)),
                .reg_write    (reg_write),
                .reg_offset   (offset[5:0]),
                .reg_wdata    (reg_wdata),
                .reg_rdata    (dom_rdata[g*DW+:DW]),
                .snapshot     (snapshot),
                .cmd_valid    (cmd_valid && (cmd_dom == g) && !dom_rst[g]),
                .cmd_op       (cmd_op),
                .cmd_value    (cmd_value),
                .slot         (dom_slot[g]),
                .in_flight    (dom_in_flight[g]),
                .request_valid(dom_request_valid[g]),
                .request_load (dom_request_load[g]),
                .request_value(dom_request_value[g*TW+:TW]),
                .land_valid   (dom_land_valid[g]),
                .land_time    (land_time),
                .slew_valid   (dom_slew_valid[g]),
                .slew_step    (slew_step),
                .slew_left    (slew_left),
                .touch        (dom_touch[g]),
                .inc_value    (dom_inc[g*38+:38]),
                .base_value   (dom_base[g*`ATW_INC_W+:`ATW_INC_W]),
                .rate_value   (dom_rate[g*32+:32]),
                .left_value   (dom_left[g*64+:64]),
                .time_value   (dom_time[g*TW+:TW]),
                .step_epoch   (dom_step_epoch[g*EW+:EW]),
                .stepped      (dom_stepped[g])
            );

            assign tod_sec[g*`ATW_SEC_W+:`ATW_SEC_W] = dom_time[g*TW+NW+FW+:`ATW_SEC_W];
            assign tod_ns[g*NW+:NW] = dom_time[g*TW+FW+:NW];
            assign tod_frac[g*`ATW_TS_FRAC_W +: `ATW_TS_FRAC_W] = dom_time[g*TW + FW - `ATW_TS_FRAC_W +: `ATW_TS_FRAC_W];
            assign tod_epoch[g*EW+:EW] = dom_step_epoch[g*EW+:EW];
        end
    endgenerate

    assign local_time = local_reg;
    assign irq_event = {
        {(`ATW_IRQ_W - 1 - `ATW_IRQ_STEP) {1'b0}}, |dom_stepped, {`ATW_IRQ_STEP{1'b0}}
    };

endmodule
