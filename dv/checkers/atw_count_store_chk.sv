// Counter store checker

module atw_count_store_chk #(
    parameter int N = 40,
    parameter int STEP_W = 1,
    parameter logic [N-1:0] WIDE = '0,
    parameter int READ_GAP = 7,
    parameter int INDEX_W = 6,
    parameter int PEND_W = 6,
    parameter int NARROW_W = 6,
    parameter bit IN_MEMORY = 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic [N*STEP_W-1:0] inc,
    input logic                cmd_read,
    input logic                cmd_read_reg,
    input logic                cmd_clear_reg,
    input logic [INDEX_W-1:0]  cmd_index_reg,
    input logic [31:0]         rd_data,
    input logic [INDEX_W-1:0]  visit_index,
    input logic [N*PEND_W-1:0] pend_count
);

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    function automatic int unsigned step(int k);
        return WIDE[k] ? int'(inc[k*STEP_W +: STEP_W]) : int'(inc[k*STEP_W]);
    endfunction

    // Shadow count of every counter, cleared at the store's clear
    logic [31:0] shadow[N];
    logic [31:0] expect_read[2];
    logic [1:0]  expect_valid;

    always @(posedge clk) begin
        if (!rst_n) begin
            foreach (shadow[k]) shadow[k] <= '0;
            expect_valid <= '0;
        end else begin
            foreach (shadow[k]) begin
                longint unsigned next;
                next = (cmd_clear_reg && cmd_index_reg == INDEX_W'(k)) ? 0 : longint'(shadow[k]);
                next = next + step(k);
                shadow[k] <= (next > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : next[31:0];
            end
            expect_valid <= {expect_valid[0], cmd_read_reg};
            expect_read[0] <= shadow[cmd_index_reg];
            expect_read[1] <= expect_read[0];
        end
    end

    // A read returns the count of the cycle it reaches the store, zero
    // otherwise: two cycles later from memory, one cycle later from flops
    localparam int LATE = IN_MEMORY ? 1 : 0;

    assert property (expect_valid[LATE] |-> rd_data == expect_read[LATE])
        else $error("atw_count_store: read %0d, shadow count %0d", rd_data, expect_read[LATE]);
    assert property (!expect_valid[LATE] |-> rd_data == '0)
        else $error("atw_count_store: read data %h without a read", rd_data);

    // The pending width holds only for reads at least READ_GAP cycles apart
    assert property (cmd_read |=> !cmd_read [*READ_GAP-1])
        else $error("atw_count_store: reads closer than %0d cycles", READ_GAP);

    // Pending counts never overflow
    generate
        if (IN_MEMORY) begin : g_pending
            for (genvar k = 0; k < N; k++) begin : g_counter
                localparam int LIMIT = WIDE[k] ? (1 << PEND_W) - 1 : (1 << NARROW_W) - 1;
                wire restart = visit_index == INDEX_W'(k) || (cmd_clear_reg && cmd_index_reg == INDEX_W'(k));
                wire [31:0] kept = restart ? 32'd0 : 32'(pend_count[k*PEND_W +: PEND_W]);
                assert property (kept + step(k) <= LIMIT)
                    else $error("atw_count_store: pending count of counter %0d overflows", k);
            end
        end
    endgenerate

endmodule

bind atw_count_store atw_count_store_chk #(
    .N        (NUM_COUNTERS),
    .STEP_W   (STEP_W),
    .WIDE     (WIDE),
    .READ_GAP (READ_GAP),
    .INDEX_W  (INDEX_W),
    .PEND_W   (PEND_W),
    .NARROW_W (NARROW_W),
    .IN_MEMORY(IN_MEMORY)
) u_atw_count_store_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .inc          (inc),
    .cmd_read     (cmd_read),
    .cmd_read_reg (cmd_read_reg),
    .cmd_clear_reg(cmd_clear_reg),
    .cmd_index_reg(cmd_index_reg),
    .rd_data      (rd_data),
    .visit_index  (visit_index),
    .pend_count   (pend_count)
);
