// APB4 slave and global registers

`include "atw_defs.vh"

module atw_regs #(
    parameter NUM_PORTS   = 4,
    parameter NUM_DOMAINS = 4,
    parameter FIFO_DEPTH  = 16,
    parameter NUM_UNITS   = 7 + NUM_PORTS
) (
    input wire clk,
    input wire rst_n,

    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`ATW_REG_ADDR_W-1:0] s_apb_paddr,
    input  wire [`ATW_REG_DATA_W-1:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [`ATW_REG_DATA_W-1:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,
    output wire                       irq,

    // Register bus of unit u, the window at 0x400 x (u + 1)
    output wire [                NUM_UNITS-1:0] unit_valid,
    output wire [                NUM_UNITS-1:0] unit_write,
    output wire [NUM_UNITS*`ATW_REG_ADDR_W-1:0] unit_addr,
    output wire [NUM_UNITS*`ATW_REG_DATA_W-1:0] unit_wdata,
    input  wire [NUM_UNITS*`ATW_REG_DATA_W-1:0] unit_rdata,
    input  wire [                NUM_UNITS-1:0] unit_hit,

    input wire [ NUM_PORTS-1:0] port_link_up,
    input wire [`ATW_IRQ_W-1:0] irq_event,

    output wire [            `ATW_CLKID_W-1:0] cfg_clock_id,
    output wire                                cfg_clock_id_set,
    output wire [             NUM_DOMAINS-1:0] cfg_dom_enable,
    output wire [           NUM_DOMAINS*8-1:0] cfg_dom_number,
    output wire [           NUM_DOMAINS*4-1:0] cfg_dom_major_sdo,
    output wire [           NUM_DOMAINS*8-1:0] cfg_dom_minor_sdo,
    output wire [               NUM_PORTS-1:0] port_rst,
    output wire [             NUM_DOMAINS-1:0] dom_rst,
    output wire [             NUM_DOMAINS-1:0] dom_rst_rise,
    output wire [  NUM_PORTS*`ATW_EPOCH_W-1:0] port_epoch,
    output wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0] dom_epoch
);

    localparam NP = NUM_PORTS;
    localparam ND = NUM_DOMAINS;
    localparam DW = `ATW_REG_DATA_W;
    localparam AW = `ATW_REG_ADDR_W;
    localparam EW = `ATW_EPOCH_W;

    localparam NU = NUM_UNITS;
    localparam OW = 10;

    // Access cycles after the setup cycle. The units see their bus in the
    // second, answer in the third to fifth, and PREADY is high in the sixth.
    localparam STEP_W = 3;
    localparam [STEP_W-1:0] STEP_IDLE = 3'd0;
    localparam [STEP_W-1:0] STEP_FIRST_ANSWER = 3'd2;
    localparam [STEP_W-1:0] STEP_LAST_ANSWER = 3'd5;
    localparam [STEP_W-1:0] STEP_READY = 3'd6;

    localparam [AW-1:0] CFG_BASE = `ATW_R_DOM_CFG0;
    localparam [AW-5:0] CFG_ROW = CFG_BASE[AW-1:4];
    localparam [AW-1:0] DOM_EPOCHS_OFFSET = `ATW_R_EPOCHS + 16'h0004;

    localparam integer PORTS_INT = NUM_PORTS;
    localparam integer DOMAINS_INT = NUM_DOMAINS;
    localparam integer DEPTH_INT = FIFO_DEPTH;
    localparam [3:0] PARAM_PORTS = PORTS_INT[3:0];
    localparam [3:0] PARAM_DOMAINS = DOMAINS_INT[3:0];
    localparam [7:0] PARAM_DEPTH = DEPTH_INT[7:0];

    reg     [      STEP_W-1:0] step_reg;
    reg     [      STEP_W-1:0] step_next;
    reg                        bus_valid_reg;
    reg                        bus_write_reg;
    reg     [          AW-1:0] bus_addr_reg;
    reg     [          DW-1:0] bus_wdata_reg;
    reg                        refused_reg;
    reg     [          DW-1:0] prdata_reg;
    reg                        pready_reg;
    reg                        pslverr_reg;
    reg                        hit_seen_reg;

    // Unit bus pipeline
    reg     [          NU-1:0] unit_valid_reg;
    reg     [          NU-1:0] unit_write_reg;
    reg     [       NU*OW-1:0] unit_offset_reg;
    reg     [       NU*DW-1:0] unit_wdata_reg;
    reg     [          DW-1:0] answer_data;
    reg                        answer_hit;
    wire                       answer_seen = hit_seen_reg || answer_hit;

    // Global register state
    reg     [          DW-1:0] scratch_reg;
    reg     [  `ATW_IRQ_W-1:0] irq_status_reg;
    reg     [  `ATW_IRQ_W-1:0] irq_status_next;
    reg     [  `ATW_IRQ_W-1:0] irq_enable_reg;
    reg                        irq_reg;
    reg     [`ATW_CLKID_W-1:0] clock_id_reg;
    reg                        clock_id_set_reg;
    reg     [          NP-1:0] port_reset_reg;
    reg     [          ND-1:0] dom_reset_reg;
    reg     [          ND-1:0] dom_enable_reg;
    reg     [        ND*8-1:0] dom_number_reg;
    reg     [        ND*4-1:0] dom_major_reg;
    reg     [        ND*8-1:0] dom_minor_reg;
    reg     [          NP-1:0] port_rst_reg;
    reg     [          NP-1:0] port_rst_next;
    reg     [          ND-1:0] dom_rst_reg;
    reg     [          ND-1:0] dom_rst_next;
    reg     [          ND-1:0] dom_rst_rise_reg;
    reg     [       NP*EW-1:0] port_epoch_reg;
    reg     [       ND*EW-1:0] dom_epoch_reg;

    // Register bus response of this block
    reg     [          DW-1:0] local_rdata;
    reg                        local_hit;
    reg     [          DW-1:0] regs_rdata_reg;
    reg                        regs_hit_reg;

    wire                       setup = s_apb_psel && !s_apb_penable && (step_reg == STEP_IDLE);
    wire                       strobe_error = s_apb_pwrite && (s_apb_pstrb != 4'hF);

    // An access phase with no counted setup lost its setup to a core reset.
    // It is answered with an error and reaches no unit, so the master is
    // never left waiting for PREADY.
    wire                       lost = s_apb_psel && s_apb_penable && (step_reg == STEP_IDLE);

    integer                    p;
    integer                    d;
    integer                    u;

    // Count the access cycles
    always @(*) begin
        step_next = step_reg;
        if (setup || lost) begin
            step_next = step_reg + 1'b1;
        end else if (step_reg == STEP_READY) begin
            step_next = STEP_IDLE;
        end else if (step_reg != STEP_IDLE) begin
            step_next = step_reg + 1'b1;
        end
    end

    // Merge the answers of this block and the units
    always @(*) begin
        answer_data = regs_rdata_reg;
        answer_hit  = regs_hit_reg;
        for (u = 0; u < NU; u = u + 1) begin
            answer_data = answer_data | unit_rdata[u*DW+:DW];
            answer_hit  = answer_hit | unit_hit[u];
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            step_reg      <= STEP_IDLE;
            bus_valid_reg <= 1'b0;
            bus_write_reg <= 1'b0;
            bus_addr_reg  <= {AW{1'b0}};
            bus_wdata_reg <= {DW{1'b0}};
            refused_reg   <= 1'b0;
            prdata_reg    <= {DW{1'b0}};
            hit_seen_reg  <= 1'b0;
            pready_reg    <= 1'b0;
            pslverr_reg   <= 1'b0;
        end else begin
            step_reg      <= step_next;

            // Issue the bus access, a write with partial strobes stays here
            bus_valid_reg <= setup && !strobe_error;
            if (setup) begin
                bus_write_reg <= s_apb_pwrite;
                bus_addr_reg  <= s_apb_paddr;
                bus_wdata_reg <= s_apb_pwdata;
                refused_reg   <= strobe_error;
            end else if (lost) begin
                bus_write_reg <= s_apb_pwrite;
                refused_reg   <= 1'b1;
            end

            // Collect the answers into the read data register
            if ((step_reg >= STEP_FIRST_ANSWER) && (step_reg <= STEP_LAST_ANSWER)) begin
                prdata_reg   <= prdata_reg | ((bus_write_reg || refused_reg) ? {DW{1'b0}} : answer_data);
                hit_seen_reg <= hit_seen_reg | answer_hit;
            end else begin
                prdata_reg   <= {DW{1'b0}};
                hit_seen_reg <= 1'b0;
            end
            pready_reg  <= (step_reg == STEP_LAST_ANSWER);
            pslverr_reg <= (step_reg == STEP_LAST_ANSWER) && (refused_reg || !answer_seen);
        end
    end

    // Register the bus of each unit in its own window
    genvar g;
    generate
        for (g = 0; g < NU; g = g + 1) begin : g_unit
            localparam [AW-OW-1:0] WINDOW = g + 1;
            wire select = bus_valid_reg && (bus_addr_reg[AW-1:OW] == WINDOW);

            always @(posedge clk) begin
                if (!rst_n) begin
                    unit_valid_reg[g]         <= 1'b0;
                    unit_write_reg[g]         <= 1'b0;
                    unit_offset_reg[g*OW+:OW] <= {OW{1'b0}};
                    unit_wdata_reg[g*DW+:DW]  <= {DW{1'b0}};
                end else begin
                    unit_valid_reg[g] <= select;
                    if (select) begin
                        unit_write_reg[g]         <= bus_write_reg;
                        unit_offset_reg[g*OW+:OW] <= bus_addr_reg[OW-1:0];
                        unit_wdata_reg[g*DW+:DW]  <= bus_wdata_reg;
                    end
                end
            end

            assign unit_addr[g*AW+:AW] = {WINDOW, unit_offset_reg[g*OW+:OW]};
        end
    endgenerate

    assign unit_valid    = unit_valid_reg;
    assign unit_write    = unit_write_reg;
    assign unit_wdata    = unit_wdata_reg;
    assign s_apb_prdata  = pready_reg ? prdata_reg : {DW{1'b0}};
    assign s_apb_pready  = pready_reg;
    assign s_apb_pslverr = pslverr_reg;

    // Decode global reads
    wire global_window = (bus_addr_reg & `ATW_WIN_MASK) == `ATW_WIN_GLOBAL;
    wire [AW-1:0] offset = bus_addr_reg & ~`ATW_WIN_MASK;
    wire global_write = bus_valid_reg && bus_write_reg && global_window;

    // Domain configuration words at DOM_CFG0 + 4d
    wire [1:0] cfg_index = offset[3:2];
    wire cfg_select = (offset[AW-1:4] == CFG_ROW) && (offset[1:0] == 2'b00) &&
                      ({30'd0, cfg_index} < DOMAINS_INT);

    always @(*) begin
        local_rdata = {DW{1'b0}};
        local_hit   = 1'b1;
        case (offset)
            `ATW_R_ID: begin
                local_rdata = `ATW_ID_VALUE;
            end
            `ATW_R_PARAMS: begin
                local_rdata = {16'd0, PARAM_DEPTH, PARAM_DOMAINS, PARAM_PORTS};
            end
            `ATW_R_SCRATCH: begin
                local_rdata = scratch_reg;
            end
            `ATW_R_IRQ_STATUS: begin
                local_rdata[`ATW_IRQ_W-1:0] = irq_status_reg;
            end
            `ATW_R_IRQ_ENABLE: begin
                local_rdata[`ATW_IRQ_W-1:0] = irq_enable_reg;
            end
            `ATW_R_CLOCK_ID_LO: begin
                local_rdata = clock_id_reg[31:0];
            end
            `ATW_R_CLOCK_ID_HI: begin
                local_rdata = clock_id_reg[63:32];
            end
            `ATW_R_PORT_RESET: begin
                local_rdata[NP-1:0] = port_reset_reg;
            end
            `ATW_R_DOM_RESET: begin
                local_rdata[ND-1:0] = dom_reset_reg;
            end
            `ATW_R_EPOCHS: begin
                local_rdata[NP*EW-1:0] = port_epoch_reg;
            end
            DOM_EPOCHS_OFFSET: begin
                local_rdata[ND*EW-1:0] = dom_epoch_reg;
            end
            default: begin
                local_hit = cfg_select;
                for (d = 0; d < ND; d = d + 1) begin
                    if (cfg_select && cfg_index == d[1:0]) begin
                        local_rdata = {
                            4'd0,
                            dom_minor_reg[d*8+:8],
                            dom_major_reg[d*4+:4],
                            dom_number_reg[d*8+:8],
                            7'd0,
                            dom_enable_reg[d]
                        };
                    end
                end
            end
        endcase
        if (!global_window) begin
            local_hit   = 1'b0;
            local_rdata = {DW{1'b0}};
        end
    end

    // Register the response like every other unit
    always @(posedge clk) begin
        if (!rst_n) begin
            regs_rdata_reg <= {DW{1'b0}};
            regs_hit_reg   <= 1'b0;
        end else begin
            regs_hit_reg <= bus_valid_reg && local_hit;
            regs_rdata_reg <= (bus_valid_reg && local_hit && !bus_write_reg) ? local_rdata : {DW{1'b0}};
        end
    end

    // Keep an event that meets its own clear
    always @(*) begin
        irq_status_next = irq_status_reg;
        if (global_write && offset == `ATW_R_IRQ_STATUS) begin
            irq_status_next = irq_status_next & ~bus_wdata_reg[`ATW_IRQ_W-1:0];
        end
        irq_status_next = irq_status_next | irq_event;
    end

    // Write global registers
    always @(posedge clk) begin
        if (!rst_n) begin
            scratch_reg      <= {DW{1'b0}};
            irq_status_reg   <= {`ATW_IRQ_W{1'b0}};
            irq_enable_reg   <= {`ATW_IRQ_W{1'b0}};
            irq_reg          <= 1'b0;
            clock_id_reg     <= {`ATW_CLKID_W{1'b0}};
            clock_id_set_reg <= 1'b0;
            port_reset_reg   <= {NP{1'b0}};
            dom_reset_reg    <= {ND{1'b0}};
            dom_enable_reg   <= {ND{1'b0}};
            for (d = 0; d < ND; d = d + 1) begin
                dom_number_reg[d*8+:8] <= d[7:0];
                dom_major_reg[d*4+:4]  <= `ATW_SDO_GPTP;
                dom_minor_reg[d*8+:8]  <= 8'd0;
            end
        end else begin
            irq_status_reg <= irq_status_next;
            irq_reg        <= |(irq_status_reg & irq_enable_reg);
            if (global_write) begin
                case (offset)
                    `ATW_R_SCRATCH: begin
                        scratch_reg <= bus_wdata_reg;
                    end
                    `ATW_R_IRQ_ENABLE: begin
                        irq_enable_reg <= bus_wdata_reg[`ATW_IRQ_W-1:0];
                    end
                    // Lock the identity once the high word is written. A later change could give a
                    // Pdelay_Resp_Follow_Up another sourcePortIdentity than its Pdelay_Resp.
                    `ATW_R_CLOCK_ID_LO: begin
                        if (!clock_id_set_reg) begin
                            clock_id_reg[31:0] <= bus_wdata_reg;
                        end
                    end
                    `ATW_R_CLOCK_ID_HI: begin
                        if (!clock_id_set_reg) begin
                            clock_id_reg[63:32] <= bus_wdata_reg;
                            clock_id_set_reg    <= 1'b1;
                        end
                    end
                    `ATW_R_PORT_RESET: begin
                        port_reset_reg <= bus_wdata_reg[NP-1:0];
                    end
                    `ATW_R_DOM_RESET: begin
                        dom_reset_reg <= bus_wdata_reg[ND-1:0];
                    end
                    default: begin
                        for (d = 0; d < ND; d = d + 1) begin
                            if (cfg_select && cfg_index == d[1:0]) begin
                                dom_enable_reg[d]      <= bus_wdata_reg[0];
                                dom_number_reg[d*8+:8] <= bus_wdata_reg[15:8];
                                dom_major_reg[d*4+:4]  <= bus_wdata_reg[19:16];
                                dom_minor_reg[d*8+:8]  <= bus_wdata_reg[27:20];
                            end
                        end
                    end
                endcase
            end
        end
    end

    // Derive port and domain resets
    always @(*) begin
        port_rst_next = port_reset_reg | ~port_link_up;
        dom_rst_next  = dom_reset_reg | ~dom_enable_reg;
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            port_rst_reg     <= {NP{1'b1}};
            dom_rst_reg      <= {ND{1'b1}};
            dom_rst_rise_reg <= {ND{1'b0}};
            port_epoch_reg   <= {(NP * EW) {1'b0}};
            dom_epoch_reg    <= {(ND * EW) {1'b0}};
        end else begin
            port_rst_reg     <= port_rst_next;
            dom_rst_reg      <= dom_rst_next;
            dom_rst_rise_reg <= dom_rst_next & ~dom_rst_reg;
            for (p = 0; p < NP; p = p + 1) begin
                if (port_rst_next[p] && !port_rst_reg[p]) begin
                    port_epoch_reg[p*EW+:EW] <= port_epoch_reg[p*EW+:EW] + 1'b1;
                end
            end
            for (d = 0; d < ND; d = d + 1) begin
                if (dom_rst_next[d] && !dom_rst_reg[d]) begin
                    dom_epoch_reg[d*EW+:EW] <= dom_epoch_reg[d*EW+:EW] + 1'b1;
                end
            end
        end
    end

    assign irq               = irq_reg;
    assign cfg_clock_id      = clock_id_reg;
    assign cfg_clock_id_set  = clock_id_set_reg;
    assign cfg_dom_enable    = dom_enable_reg;
    assign cfg_dom_number    = dom_number_reg;
    assign cfg_dom_major_sdo = dom_major_reg;
    assign cfg_dom_minor_sdo = dom_minor_reg;
    assign port_rst          = port_rst_reg;
    assign dom_rst           = dom_rst_reg;
    assign dom_rst_rise      = dom_rst_rise_reg;
    assign port_epoch        = port_epoch_reg;
    assign dom_epoch         = dom_epoch_reg;

endmodule
