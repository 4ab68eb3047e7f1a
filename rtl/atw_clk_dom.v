// Domain clock with step, load and slew

`include "atw_defs.vh"

module atw_clk_dom (
    input wire clk,
    input wire rst_n,

    // Register access decoded for this domain
    input  wire                       reg_select,
    input  wire                       reg_write,
    input  wire [                5:0] reg_offset,
    input  wire [`ATW_REG_DATA_W-1:0] reg_wdata,
    output reg  [`ATW_REG_DATA_W-1:0] reg_rdata,
    input  wire                       snapshot,

    // Servo command for this domain
    input wire                    cmd_valid,
    input wire [`ATW_CLKOP_W-1:0] cmd_op,
    input wire [ `ATW_TIME_W-1:0] cmd_value,

    // Shared step and slew unit
    input  wire                   slot,
    input  wire                   in_flight,
    output wire                   request_valid,
    output wire                   request_load,
    output wire [`ATW_TIME_W-1:0] request_value,
    input  wire                   land_valid,
    input  wire [`ATW_TIME_W-1:0] land_time,
    input  wire                   slew_valid,
    input  wire [           37:0] slew_step,
    input  wire [           63:0] slew_left,
    output wire                   touch,
    output wire [           37:0] inc_value,
    output wire [ `ATW_INC_W-1:0] base_value,
    output wire [           31:0] rate_value,
    output wire [           63:0] left_value,

    output wire [ `ATW_TIME_W-1:0] time_value,
    output wire [`ATW_EPOCH_W-1:0] step_epoch,
    output wire                    stepped
);

    localparam TW = `ATW_TIME_W;
    localparam SW = `ATW_SEC_W;
    localparam NW = `ATW_NS_W;
    localparam FW = `ATW_FRAC_W;
    localparam DW = `ATW_REG_DATA_W;
    localparam EW = `ATW_EPOCH_W;

    // Effective increment {ns[5:0], frac}
    localparam EIW = 38;

    localparam [NW:0] NS_PER_SEC = 31'd1000000000;
    localparam [`ATW_INC_W-1:0] INC_NOMINAL = `ATW_INC_NOMINAL;

    // Register offsets inside the domain block
    localparam [5:0] OFF_TIME_FRAC = 6'h00;
    localparam [5:0] OFF_TIME_NS = 6'h04;
    localparam [5:0] OFF_TIME_SEC_LO = 6'h08;
    localparam [5:0] OFF_TIME_SEC_HI = 6'h0C;
    localparam [5:0] OFF_INC_NS = 6'h10;
    localparam [5:0] OFF_INC_FRAC = 6'h14;
    localparam [5:0] OFF_ADJ = 6'h18;
    localparam [5:0] OFF_STEP_DROPPED = 6'h1C;
    localparam [5:0] OFF_SET_FRAC = 6'h20;
    localparam [5:0] OFF_SET_NS = 6'h24;
    localparam [5:0] OFF_SET_SEC_LO = 6'h28;
    localparam [5:0] OFF_SET_SEC_HI = 6'h2C;
    localparam [5:0] OFF_CMD = 6'h30;
    localparam [5:0] OFF_SLEW_RATE = 6'h34;
    localparam [5:0] OFF_SLEW_AMOUNT = 6'h38;
    localparam [5:0] OFF_STEP_STATUS = 6'h3C;

    localparam [1:0] CMD_LOAD = 2'd1;
    localparam [1:0] CMD_STEP = 2'd2;
    localparam [1:0] CMD_SLEW = 2'd3;

    // Advance a clock value by less than one second
    function [TW-1:0] clock_add;
        input [TW-1:0] value;
        input [EIW-1:0] increment;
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
            frac_sum = {1'b0, value[`ATW_TIME_FRAC]} + {1'b0, increment[FW-1:0]};
            ns_base = {2'b00, value[`ATW_TIME_NS]} + {{(NW+2-(EIW-FW)){1'b0}}, increment[EIW-1:FW]};
            ns_plain = ns_base[NW-1:0];
            ns_plain_carry = ns_base[NW-1:0] + 1'b1;
            ns_wrapped = ns_base - {1'b0, NS_PER_SEC};
            ns_wrapped_carry = ns_base - {1'b0, NS_PER_SEC} + 1'b1;
            ns_stay = frac_sum[FW] ? ns_plain_carry : ns_plain;
            ns_wrap = frac_sum[FW] ? ns_wrapped_carry : ns_wrapped;
            if (!ns_wrap[NW+1]) begin
                clock_add = {value[`ATW_TIME_SEC] + 1'b1, ns_wrap[NW-1:0], frac_sum[FW-1:0]};
            end else begin
                clock_add = {value[`ATW_TIME_SEC], ns_stay, frac_sum[FW-1:0]};
            end
        end
    endfunction

    // Running clock
    reg [TW-1:0] time_reg;
    reg [EW-1:0] epoch_reg;
    reg stepped_reg;
    reg [EIW-1:0] inc_reg;

    // Registers
    reg [4:0] base_ns_reg;
    reg [FW-1:0] base_frac_reg;
    reg [31:0] adj_reg;
    reg [DW-1:0] dropped_reg;
    reg [FW-1:0] set_frac_reg;
    reg [NW-1:0] set_ns_reg;
    reg [SW-1:0] set_sec_reg;
    reg [31:0] slew_rate_reg;
    reg [31:0] slew_amount_reg;
    reg [15:0] step_count_reg;
    reg [TW-1:0] snap_reg;

    // Slew left and the step held until the next visit
    reg [63:0] slew_left_reg;
    reg [EIW-1:0] slew_step_reg;

    // Time command waiting for the slot, and an APB command behind it
    reg waiting_reg;
    reg waiting_apb_reg;
    reg waiting_load_reg;
    reg [TW-1:0] servo_value_reg;
    reg apb_pending_reg;
    reg apb_pending_load_reg;

    wire apb_write = reg_select && reg_write;
    wire apb_cmd = apb_write && (reg_offset == OFF_CMD);
    wire apb_load = apb_cmd && (reg_wdata[1:0] == CMD_LOAD);
    wire apb_step = apb_cmd && (reg_wdata[1:0] == CMD_STEP);
    wire apb_slew = apb_cmd && (reg_wdata[1:0] == CMD_SLEW);
    wire servo_time = cmd_valid && ((cmd_op == `ATW_CLKOP_STEP) || (cmd_op == `ATW_CLKOP_LOAD));
    wire servo_freq = cmd_valid && (cmd_op == `ATW_CLKOP_FREQ);
    wire busy = waiting_reg || in_flight;

    // Choose the time command, APB first. One waits for the slot at a time,
    // and an APB command that meets it waits behind it in a one-entry slot,
    // which is enough because APB accesses are at least four cycles apart.
    reg front_valid;
    reg front_apb;
    reg front_load;
    always @(*) begin
        front_valid = 1'b0;
        front_apb   = 1'b0;
        front_load  = 1'b0;
        if (waiting_reg) begin
            front_valid = 1'b1;
            front_apb   = waiting_apb_reg;
            front_load  = waiting_load_reg;
        end else if (!in_flight) begin
            if (apb_pending_reg) begin
                front_valid = 1'b1;
                front_apb   = 1'b1;
                front_load  = apb_pending_load_reg;
            end else if (apb_load || apb_step) begin
                front_valid = 1'b1;
                front_apb   = 1'b1;
                front_load  = apb_load;
            end else if (servo_time) begin
                front_valid = 1'b1;
                front_load  = (cmd_op == `ATW_CLKOP_LOAD);
            end
        end
    end

    wire front_taken = front_valid && slot;
    wire front_new = front_valid && !waiting_reg;

    // A servo time command loses to APB or to a command in progress
    wire servo_dropped = servo_time && (busy || apb_pending_reg || apb_load || apb_step);

    // Form the increment of the next cycle from the held slew
    wire [EIW-1:0] inc_next = {1'b0, base_ns_reg, base_frac_reg} + {{(EIW-32){adj_reg[31]}}, adj_reg}
                            + slew_step_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            time_reg             <= {TW{1'b0}};
            epoch_reg            <= {EW{1'b0}};
            stepped_reg          <= 1'b0;
            inc_reg              <= {1'b0, `ATW_INC_NOMINAL};
            base_ns_reg          <= INC_NOMINAL[`ATW_INC_W-1:FW];
            base_frac_reg        <= INC_NOMINAL[FW-1:0];
            adj_reg              <= 32'd0;
            dropped_reg          <= {DW{1'b0}};
            set_frac_reg         <= {FW{1'b0}};
            set_ns_reg           <= {NW{1'b0}};
            set_sec_reg          <= {SW{1'b0}};
            slew_rate_reg        <= 32'h0400_0000;
            slew_left_reg        <= 64'd0;
            slew_step_reg        <= {EIW{1'b0}};
            step_count_reg       <= 16'd0;
            snap_reg             <= {TW{1'b0}};
            waiting_reg          <= 1'b0;
            waiting_apb_reg      <= 1'b0;
            waiting_load_reg     <= 1'b0;
            apb_pending_reg      <= 1'b0;
            apb_pending_load_reg <= 1'b0;
        end else begin
            time_reg <= land_valid ? land_time : clock_add(time_reg, inc_reg);
            inc_reg  <= inc_next;

            // Hold a command until the slot, and an APB command behind it
            if (front_taken) begin
                waiting_reg <= 1'b0;
            end else if (front_new) begin
                waiting_reg      <= 1'b1;
                waiting_apb_reg  <= front_apb;
                waiting_load_reg <= front_load;
            end
            if (front_new && !waiting_reg && !in_flight && apb_pending_reg) begin
                apb_pending_reg <= 1'b0;
            end
            if ((apb_load || apb_step) && (busy || apb_pending_reg)) begin
                apb_pending_reg      <= 1'b1;
                apb_pending_load_reg <= apb_load;
            end

            // Count the step, the clock takes the target this cycle
            stepped_reg <= land_valid;
            if (land_valid) begin
                epoch_reg <= epoch_reg + 1'b1;
                if (step_count_reg != 16'hFFFF) begin
                    step_count_reg <= step_count_reg + 1'b1;
                end
            end

            // A new slew replaces the one in progress, a step cancels it
            if (apb_slew) begin
                slew_left_reg <= {slew_amount_reg, 32'd0};
                slew_step_reg <= {EIW{1'b0}};
            end else if (land_valid) begin
                slew_left_reg <= 64'd0;
                slew_step_reg <= {EIW{1'b0}};
            end else if (slew_valid) begin
                slew_left_reg <= slew_left;
                slew_step_reg <= slew_step;
            end

            if (servo_freq) begin
                adj_reg <= cmd_value[31:0];
            end

            if (servo_dropped && (dropped_reg != {DW{1'b1}})) begin
                dropped_reg <= dropped_reg + 1'b1;
            end

            if (snapshot) begin
                snap_reg <= time_reg;
            end

            // Write the registers
            if (apb_write) begin
                case (reg_offset)
                    OFF_INC_NS: begin
                        base_ns_reg <= reg_wdata[4:0];
                    end
                    OFF_INC_FRAC: begin
                        base_frac_reg <= reg_wdata;
                    end
                    OFF_STEP_DROPPED: begin
                        dropped_reg <= {DW{1'b0}};
                    end
                    OFF_SET_FRAC: begin
                        set_frac_reg <= reg_wdata;
                    end
                    OFF_SET_NS: begin
                        set_ns_reg <= reg_wdata[NW-1:0];
                    end
                    OFF_SET_SEC_LO: begin
                        set_sec_reg[31:0] <= reg_wdata;
                    end
                    OFF_SET_SEC_HI: begin
                        set_sec_reg[SW-1:32] <= reg_wdata[SW-33:0];
                    end
                    OFF_SLEW_RATE: begin
                        slew_rate_reg <= reg_wdata;
                    end
                    default: begin
                    end
                endcase
            end
        end
    end

    // Keep the operand of a servo command that waits for the slot
    always @(posedge clk) begin
        if (front_new && !front_apb) begin
            servo_value_reg <= cmd_value;
        end
    end

    // Slew amount is written as ns and read back as whole ns remaining
    always @(posedge clk) begin
        if (!rst_n) begin
            slew_amount_reg <= 32'd0;
        end else if (apb_write && reg_offset == OFF_SLEW_AMOUNT) begin
            slew_amount_reg <= reg_wdata;
        end
    end

    // Select the read word
    always @(*) begin
        reg_rdata = {DW{1'b0}};
        case (reg_offset)
            OFF_TIME_FRAC: begin
                reg_rdata = snap_reg[`ATW_TIME_FRAC];
            end
            OFF_TIME_NS: begin
                reg_rdata = {{(DW - NW) {1'b0}}, snap_reg[`ATW_TIME_NS]};
            end
            OFF_TIME_SEC_LO: begin
                reg_rdata = snap_reg[`ATW_NS_W+`ATW_FRAC_W+31:`ATW_NS_W+`ATW_FRAC_W];
            end
            OFF_TIME_SEC_HI: begin
                reg_rdata = {16'd0, snap_reg[TW-1:TW-16]};
            end
            OFF_INC_NS: begin
                reg_rdata = {27'd0, base_ns_reg};
            end
            OFF_INC_FRAC: begin
                reg_rdata = base_frac_reg;
            end
            OFF_ADJ: begin
                reg_rdata = adj_reg;
            end
            OFF_STEP_DROPPED: begin
                reg_rdata = dropped_reg;
            end
            OFF_SET_FRAC: begin
                reg_rdata = set_frac_reg;
            end
            OFF_SET_NS: begin
                reg_rdata = {{(DW - NW) {1'b0}}, set_ns_reg};
            end
            OFF_SET_SEC_LO: begin
                reg_rdata = set_sec_reg[31:0];
            end
            OFF_SET_SEC_HI: begin
                reg_rdata = {16'd0, set_sec_reg[SW-1:32]};
            end
            OFF_SLEW_RATE: begin
                reg_rdata = slew_rate_reg;
            end
            OFF_SLEW_AMOUNT: begin
                reg_rdata = slew_left_reg[63:32];
            end
            OFF_STEP_STATUS: begin
                reg_rdata = {step_count_reg, 12'd0, epoch_reg};
            end
            default: begin
                reg_rdata = {DW{1'b0}};
            end
        endcase
    end

    assign request_valid = front_valid;
    assign request_load = front_load;
    assign request_value = front_apb ? {set_sec_reg, set_ns_reg, set_frac_reg} :
                           (waiting_reg ? servo_value_reg : cmd_value);
    assign touch = apb_slew || land_valid;
    assign inc_value = inc_reg;
    assign base_value = {base_ns_reg, base_frac_reg};
    assign rate_value = slew_rate_reg;
    assign left_value = slew_left_reg;
    assign time_value = time_reg;
    assign step_epoch = epoch_reg;
    assign stepped = stepped_reg;

endmodule
