// FIFO checker

module atw_fifo_chk #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic               s_valid,
    input logic               s_ready,
    input logic [  WIDTH-1:0] s_data,
    input logic               m_valid,
    input logic               m_ready,
    input logic [  WIDTH-1:0] m_data,
    input logic [LEVEL_W-1:0] level
);

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // Flow control
    assert property (s_ready == (!clear && level != DEPTH))
        else $error("atw_fifo: s_ready does not match level %0d", level);
    assert property ((level == DEPTH) |-> !(s_valid && s_ready))
        else $error("atw_fifo: push while full");
    assert property ((level == 0) |-> !m_valid)
        else $error("atw_fifo: m_valid while empty");
    assert property ((level == 0) |-> !(m_valid && m_ready))
        else $error("atw_fifo: pop while empty");

    // Level bounds and tracking
    assert property (level <= DEPTH)
        else $error("atw_fifo: level %0d above depth %0d", level, DEPTH);
    assert property (clear |=> (level == 0))
        else $error("atw_fifo: clear left level %0d", level);
    assert property (!clear |=> (level == $past(level) + ($past(s_valid && s_ready) ? 1 : 0)
                                          - ($past(m_valid && m_ready) ? 1 : 0)))
        else $error("atw_fifo: level %0d does not follow push and pop", level);

    assert property (m_valid == (level != 0))
        else $error("atw_fifo: m_valid does not match level %0d", level);

    // Entries leave in the order they came, each exactly once
    logic [WIDTH-1:0] queue[$];

    // The assertion reads a flag from a registered copy of the queue head,
    // because a queue or a FIFO array named in a property is copied whole at
    // every sampling point. The flag is public, or Verilator folds it back
    // into the FIFO array that m_data reads.
    logic             head_valid = 1'b0;
    logic [WIDTH-1:0] head_data;
    logic             head_match /*verilator public_flat_rd*/;

    always_ff @(posedge clk) begin
        if (!rst_n || clear) begin
            queue.delete();
        end else begin
            if (m_valid && m_ready && queue.size() != 0) begin
                void'(queue.pop_front());
            end
            if (s_valid && s_ready) begin
                queue.push_back(s_data);
            end
        end

        // Copy the head after the update
        head_valid <= queue.size() != 0;
        if (queue.size() != 0) begin
            head_data <= queue[0];
        end
    end

    assign head_match = head_valid && m_data == head_data;

    assert property (m_valid && m_ready |-> head_match)
        else $error("atw_fifo: popped data is not the oldest entry");

endmodule

bind atw_fifo atw_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_atw_fifo_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .clear  (clear),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .level  (level)
);
