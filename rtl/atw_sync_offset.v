// Atwater-PTP offset sample arithmetic

`include "atw_defs.vh"

module atw_sync_offset (
    input  wire                   clk,
    input  wire [  `ATW_TS_W-1:0] ingress,
    input  wire [ `ATW_WTS_W-1:0] origin,
    input  wire [ `ATW_IVL_W-1:0] correction,
    output wire [`ATW_TIME_W-1:0] offset,
    output wire                   fit
);

    localparam IW = `ATW_IVL_W;

    reg signed [`ATW_SEC_W-1:0] sec_reg;
    reg signed [          49:0] ns_reg;
    reg        [          15:0] frac_reg;
    reg                         fit_reg;
    reg signed [`ATW_SEC_W-1:0] sec_out_reg;
    reg        [          29:0] ns_out_reg;
    reg        [          15:0] frac_out_reg;
    reg                         fit_out_reg;
    reg signed [          49:0] ns_raw;
    // Only the low 30 bits survive the normalization
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [          49:0] ns_fixed;
    /* verilator lint_on UNUSEDSIGNAL */
    reg signed [`ATW_SEC_W-1:0] sec_fixed;

    // Subtract origin and corrections, borrowing through the fraction
    always @(*) begin
        ns_raw = {20'd0, ingress[`ATW_TS_NS]} - {18'd0, origin[`ATW_WTS_NS]}
               - {{2{correction[IW-1]}}, correction[IW-1:16]}
               - {49'd0, (ingress[`ATW_TS_FRAC] < correction[15:0])};
    end

    always @(posedge clk) begin
        sec_reg <= ingress[`ATW_TS_SEC] - origin[`ATW_WTS_SEC];
        ns_reg <= ns_raw;
        frac_reg <= ingress[`ATW_TS_FRAC] - correction[15:0];

        // Reject an origin past 10^9 ns or corrections of 2^29 ns and more
        fit_reg  <= (origin[`ATW_WTS_NS] < 32'd1000000000)
                 && ((correction[IW-1:45] == 19'd0) || (&correction[IW-1:45]));
    end

    // Bring the nanoseconds back into [0, 10^9)
    always @(*) begin
        if (ns_reg < -50'sd1000000000) begin
            ns_fixed  = ns_reg + 50'sd2000000000;
            sec_fixed = sec_reg - 48'sd2;
        end else if (ns_reg < 50'sd0) begin
            ns_fixed  = ns_reg + 50'sd1000000000;
            sec_fixed = sec_reg - 48'sd1;
        end else if (ns_reg >= 50'sd1000000000) begin
            ns_fixed  = ns_reg - 50'sd1000000000;
            sec_fixed = sec_reg + 48'sd1;
        end else begin
            ns_fixed  = ns_reg;
            sec_fixed = sec_reg;
        end
    end

    always @(posedge clk) begin
        sec_out_reg  <= sec_fixed;
        ns_out_reg   <= ns_fixed[29:0];
        frac_out_reg <= frac_reg;
        fit_out_reg  <= fit_reg;
    end

    assign offset = {sec_out_reg, ns_out_reg, frac_out_reg, 16'd0};
    assign fit    = fit_out_reg;

endmodule
