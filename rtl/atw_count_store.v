// Statistics counter store

`include "atw_defs.vh"

module atw_count_store #(
    parameter                    NUM_COUNTERS = 40,
    parameter                    STEP_W       = 1,
    parameter                    MAX_STEP     = 1,
    parameter [NUM_COUNTERS-1:0] WIDE         = {NUM_COUNTERS{1'b0}},
    parameter                    READ_GAP     = 7,
    parameter                    MEMORY_MIN   = 28,
    parameter                    INDEX_W      = (NUM_COUNTERS > 1) ? $clog2(NUM_COUNTERS) : 1
) (
    input wire clk,
    input wire rst_n,

    // Increment of each counter, a wide counter takes the whole step
    input wire [NUM_COUNTERS*STEP_W-1:0] inc,

    // Register access, decoded from the unit's bus
    input  wire               cmd_read,
    input  wire               cmd_clear,
    input  wire [INDEX_W-1:0] cmd_index,
    output wire [       31:0] rd_data
);

    localparam N = NUM_COUNTERS;

    // Keep the counters in a two-port macro from MEMORY_MIN counters on. Below
    // that the 64 x 32 macro (52,621 um2) saves too little or nothing against
    // the flops and read multiplexer it replaces.
    localparam IN_MEMORY = (N >= MEMORY_MIN);

    // Longest time between two flusher visits of a counter: one turn, plus
    // one cycle for each read, which arrives at most every READ_GAP cycles
    localparam VISIT_CYCLES = N + N / (READ_GAP - 1) + 1;
    localparam NARROW_W = $clog2(VISIT_CYCLES + 1);
    localparam PEND_BITS = $clog2(MAX_STEP * VISIT_CYCLES + 1);
    localparam PEND_W = (PEND_BITS > STEP_W) ? PEND_BITS : STEP_W + 1;
    localparam [PEND_W-1:0] NARROW_MASK = {PEND_W{1'b1}} >> (PEND_W - NARROW_W);
    localparam [STEP_W-1:0] STEP_ONE = 1;
    localparam integer LAST_COUNTER = N - 1;
    localparam [INDEX_W-1:0] LAST_INDEX = LAST_COUNTER[INDEX_W-1:0];

    reg                    cmd_read_reg;
    reg                    cmd_clear_reg;
    reg     [ INDEX_W-1:0] cmd_index_reg;
    reg     [        31:0] rd_data_reg;
    wire    [ INDEX_W-1:0] visit_index;

    // Pending counts and zero flags as the bound checker sees them
    /* verilator lint_off UNUSEDSIGNAL */
    wire    [N*PEND_W-1:0] pend_count;
    wire    [       N-1:0] zero_flag;
    /* verilator lint_on UNUSEDSIGNAL */

    reg     [       N-1:0] visit_hit;
    reg     [       N-1:0] clear_hit;
    integer                i;

    // Latch the access
    always @(posedge clk) begin
        if (!rst_n) begin
            cmd_read_reg  <= 1'b0;
            cmd_clear_reg <= 1'b0;
            cmd_index_reg <= {INDEX_W{1'b0}};
        end else begin
            cmd_read_reg  <= cmd_read;
            cmd_clear_reg <= cmd_clear;
            cmd_index_reg <= cmd_index;
        end
    end

    assign rd_data = rd_data_reg;

    // Decode the visited and the cleared counter
    always @(*) begin
        for (i = 0; i < N; i = i + 1) begin
            visit_hit[i] = (visit_index == i[INDEX_W-1:0]);
            clear_hit[i] = cmd_clear_reg && (cmd_index_reg == i[INDEX_W-1:0]);
        end
    end

    function automatic [PEND_W-1:0] step_of;
        input [STEP_W-1:0] step;
        input wide;
        begin
            step_of = {{(PEND_W - STEP_W) {1'b0}}, wide ? step : (step & STEP_ONE)};
        end
    endfunction

    function automatic [31:0] saturating_add;
        input [31:0] value;
        input [PEND_W-1:0] amount;
        reg [32:0] sum;
        begin
            sum            = {1'b0, value} + {{(33 - PEND_W) {1'b0}}, amount};
            saturating_add = sum[32] ? 32'hFFFF_FFFF : sum[31:0];
        end
    endfunction

    generate
        if (IN_MEMORY) begin : g_memory
            reg  [N*PEND_W-1:0] pend_reg;
            reg  [N*PEND_W-1:0] pend_next;
            reg  [       N-1:0] zero_reg;
            reg  [       N-1:0] zero_next;
            reg  [ INDEX_W-1:0] flush_index_reg;
            reg                 fetch_valid_reg;
            reg                 fetch_read_reg;
            reg  [ INDEX_W-1:0] fetch_index_reg;
            reg  [  PEND_W-1:0] fetch_pend_reg;
            reg                 fetch_zero_reg;
            reg                 last_valid_reg;
            reg  [ INDEX_W-1:0] last_index_reg;
            reg  [        31:0] last_sum_reg;
            reg  [  PEND_W-1:0] visit_pend;
            reg                 visit_zero;
            reg  [        31:0] base;
            wire [        31:0] mem_word;
            wire [        31:0] sum = saturating_add(base, fetch_pend_reg);

            assign visit_index = cmd_read_reg ? cmd_index_reg : flush_index_reg;
            assign pend_count  = pend_reg;
            assign zero_flag   = zero_reg;

            // Take the pending count and zero flag of the visited counter
            always @(*) begin : visit_select
                integer k;

                visit_pend = {PEND_W{1'b0}};
                visit_zero = 1'b0;
                for (k = 0; k < N; k = k + 1) begin
                    if (visit_hit[k]) begin
                        visit_pend = pend_reg[k*PEND_W+:PEND_W];
                        visit_zero = zero_reg[k];
                    end
                end
            end

            // Restart the pending count at a visit or a clear, which also
            // keeps the increment of its own cycle
            always @(*) begin : pending_update
                integer k;

                for (k = 0; k < N; k = k + 1) begin
                    pend_next[k*PEND_W+:PEND_W] = step_of(inc[k*STEP_W+:STEP_W], WIDE[k]);
                    if (!visit_hit[k] && !clear_hit[k]) begin
                        pend_next[k*PEND_W+:PEND_W] = pend_next[k*PEND_W+:PEND_W] +
                            pend_reg[k*PEND_W+:PEND_W];
                    end
                    if (!WIDE[k]) begin
                        pend_next[k*PEND_W+:PEND_W] = pend_next[k*PEND_W+:PEND_W] & NARROW_MASK;
                    end
                    zero_next[k] = clear_hit[k] || (zero_reg[k] && !visit_hit[k]);
                end
            end

            // Use the sum still on its way to the memory when the same counter comes again
            always @(*) begin
                if (fetch_zero_reg) begin
                    base = 32'd0;
                end else if (last_valid_reg && last_index_reg == fetch_index_reg) begin
                    base = last_sum_reg;
                end else begin
                    base = mem_word;
                end
            end

            always @(posedge clk) begin
                if (!rst_n) begin
                    pend_reg        <= {(N * PEND_W) {1'b0}};
                    zero_reg        <= {N{1'b1}};
                    flush_index_reg <= {INDEX_W{1'b0}};
                    fetch_valid_reg <= 1'b0;
                    fetch_read_reg  <= 1'b0;
                    fetch_index_reg <= {INDEX_W{1'b0}};
                    fetch_pend_reg  <= {PEND_W{1'b0}};
                    fetch_zero_reg  <= 1'b1;
                    last_valid_reg  <= 1'b0;
                    last_index_reg  <= {INDEX_W{1'b0}};
                    last_sum_reg    <= 32'd0;
                    rd_data_reg     <= 32'd0;
                end else begin
                    pend_reg <= pend_next;
                    zero_reg <= zero_next;

                    // Step the flusher, a read takes its cycle
                    if (!cmd_read_reg) begin
                        flush_index_reg <= (flush_index_reg == LAST_INDEX) ? {INDEX_W{1'b0}} :
                            flush_index_reg + 1'b1;
                    end

                    // Fetch the memory word
                    fetch_valid_reg <= 1'b1;
                    fetch_read_reg  <= cmd_read_reg;
                    fetch_index_reg <= visit_index;
                    fetch_pend_reg  <= visit_pend;
                    fetch_zero_reg  <= visit_zero;

                    // Write back the sum and answer a read with it
                    last_valid_reg  <= fetch_valid_reg;
                    last_index_reg  <= fetch_index_reg;
                    last_sum_reg    <= sum;
                    rd_data_reg     <= fetch_read_reg ? sum : 32'd0;
                end
            end

            atw_ram_2p #(
                .WIDTH      (32),
                .DEPTH      (N),
                .FORCE_MACRO(1)
            ) u_ram (
                .clk    (clk),
                .wr_en  (fetch_valid_reg),
                .wr_addr(fetch_index_reg),
                .wr_data(sum),
                .rd_en  (1'b1),
                .rd_addr(visit_index),
                .rd_data(mem_word)
            );
        end else begin : g_flops
            reg     [N*32-1:0] count_reg;
            reg     [N*32-1:0] count_next;
            reg     [    31:0] visit_value;
            integer            k;

            assign visit_index = cmd_index_reg;
            assign pend_count  = {(N * PEND_W) {1'b0}};
            assign zero_flag   = {N{1'b0}};

            // Count, a clear restarts from the increment of its own cycle
            always @(*) begin
                visit_value = 32'd0;
                for (k = 0; k < N; k = k + 1) begin
                    if (visit_hit[k]) begin
                        visit_value = count_reg[k*32+:32];
                    end
                    count_next[k*32+:32] = clear_hit[k] ? 32'd0 : count_reg[k*32+:32];
                    count_next[k*32+:32] = saturating_add(count_next[k*32+:32],
                                                          step_of(inc[k*STEP_W+:STEP_W], WIDE[k]));
                end
            end

            always @(posedge clk) begin
                if (!rst_n) begin
                    count_reg   <= {(N * 32) {1'b0}};
                    rd_data_reg <= 32'd0;
                end else begin
                    count_reg   <= count_next;
                    rd_data_reg <= cmd_read_reg ? visit_value : 32'd0;
                end
            end
        end
    endgenerate

endmodule
