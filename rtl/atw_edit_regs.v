// Editor registers

`include "atw_defs.vh"

module atw_edit_regs (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [    `ATW_PORT_W-1:0] port_index,
    input  wire                       reg_valid,
    input  wire                       reg_write,
    input  wire [`ATW_REG_ADDR_W-1:0] reg_addr,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [`ATW_REG_DATA_W-1:0] reg_wdata,
    // verilator lint_on UNUSEDSIGNAL
    output wire [`ATW_REG_DATA_W-1:0] reg_rdata,
    output wire                       reg_hit,
    input  wire                       edited_event,
    input  wire                       skipped_event,
    input  wire                       csum_event,
    output wire [                1:0] tc_cfg
);

    // Register offsets
    localparam [7:0] OFF_TC_CFG = 8'h00;
    localparam [7:0] OFF_EDITED = 8'h10;
    localparam [7:0] OFF_CSUM = 8'h14;
    localparam [7:0] OFF_SKIPPED = 8'h18;

    reg [1:0] tc_cfg_reg;
    reg [1:0] tc_cfg_next;
    reg [31:0] edited_reg;
    reg [31:0] edited_next;
    reg [31:0] csum_reg;
    reg [31:0] csum_next;
    reg [31:0] skipped_reg;
    reg [31:0] skipped_next;
    reg [31:0] rdata_reg;
    reg [31:0] rdata_next;
    reg hit_reg;
    reg hit_next;

    wire [15:0] win_base = `ATW_WIN_PORT0 + {{(6 - `ATW_PORT_W) {1'b0}}, port_index, 10'd0} + `ATW_PWIN_EDIT;
    wire window = (reg_addr & 16'hFF00) == win_base;
    wire [7:0] offset = reg_addr[7:0];
    wire clear = reg_valid && reg_write && window;

    function [31:0] count_up;
        input [31:0] value;
        begin
            count_up = (value == 32'hFFFF_FFFF) ? value : value + 1'b1;
        end
    endfunction

    assign reg_rdata = rdata_reg;
    assign reg_hit   = hit_reg;
    assign tc_cfg    = tc_cfg_reg;

    // Count, a clear restarts from the event of the same cycle
    always @(*) begin
        edited_next  = edited_event ? count_up(edited_reg) : edited_reg;
        csum_next    = csum_event ? count_up(csum_reg) : csum_reg;
        skipped_next = skipped_event ? count_up(skipped_reg) : skipped_reg;
        if (clear && offset == OFF_EDITED) begin
            edited_next = {31'd0, edited_event};
        end
        if (clear && offset == OFF_CSUM) begin
            csum_next = {31'd0, csum_event};
        end
        if (clear && offset == OFF_SKIPPED) begin
            skipped_next = {31'd0, skipped_event};
        end
    end

    // Decode accesses
    always @(*) begin
        tc_cfg_next = tc_cfg_reg;
        hit_next    = 1'b0;
        rdata_next  = 32'd0;
        if (reg_valid && window) begin
            case (offset)
                OFF_TC_CFG: begin
                    hit_next   = 1'b1;
                    rdata_next = {30'd0, tc_cfg_reg};
                    if (reg_write) begin
                        tc_cfg_next = reg_wdata[1:0];
                    end
                end
                OFF_EDITED: begin
                    hit_next   = 1'b1;
                    rdata_next = edited_reg;
                end
                OFF_CSUM: begin
                    hit_next   = 1'b1;
                    rdata_next = csum_reg;
                end
                OFF_SKIPPED: begin
                    hit_next   = 1'b1;
                    rdata_next = skipped_reg;
                end
                default: begin
                    hit_next = 1'b0;
                end
            endcase
            if (reg_write) begin
                rdata_next = 32'd0;
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            tc_cfg_reg  <= 2'b00;
            edited_reg  <= 32'd0;
            csum_reg    <= 32'd0;
            skipped_reg <= 32'd0;
            rdata_reg   <= 32'd0;
            hit_reg     <= 1'b0;
        end else begin
            tc_cfg_reg  <= tc_cfg_next;
            edited_reg  <= edited_next;
            csum_reg    <= csum_next;
            skipped_reg <= skipped_next;
            rdata_reg   <= rdata_next;
            hit_reg     <= hit_next;
        end
    end

endmodule
