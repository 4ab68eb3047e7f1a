// Atwater-PTP periodic deadline step

module atw_interval_step (
    input  wire [31:0] now,
    input  wire [31:0] deadline,
    input  wire [31:0] interval,
    output wire [31:0] deadline_next
);

    wire [31:0] grid;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [31:0] distance;
    /* verilator lint_on UNUSEDSIGNAL */

    // Keep the grid unless it fell a whole interval behind, in wrapped order
    assign grid          = deadline + interval;
    assign distance      = now - grid;
    assign deadline_next = distance[31] ? grid : now + interval;

endmodule
