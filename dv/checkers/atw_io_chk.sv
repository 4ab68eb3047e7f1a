// Timing I/O checker

module atw_io_chk #(
    parameter NUM_PORTS = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [NUM_PORTS-1:0]  gate_start,
    input logic [NUM_PORTS+3:0]  gen_need,
    input logic                  edge_valid,
    input logic                  edge_engine,
    input logic [$clog2(NUM_PORTS+4)-1:0] edge_gen,
    input logic                  eng_request,
    input logic                  div_req_valid,
    input logic                  div_req_ready,
    input logic [79:0]           div_req_num,
    input logic [47:0]           div_req_den,
    input logic [7:0]            div_req_tag,
    input logic                  fifo_push,
    input logic                  fifo_in_ready
);

    localparam int NGEN = NUM_PORTS + 4;

    // A generator waits at most NGEN + 5 cycles for each sum: up to NGEN
    // cycles before its slot, the slot, three datapath stages and the cycle
    // of the result register. An output whose next edge passed before the sum
    // arrived needs a second sum and counts again from the first. The engine
    // holds a request for at most NGEN + 1 cycles, the cycle of its slot
    // included.
    localparam int EDGE_WAIT = NGEN + 5;

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // Gate strobes last one cycle
    genvar p;
    generate
        for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
            assert property (gate_start[p] |=> !gate_start[p])
                else $error("atw_io: gate_start[%0d] longer than one cycle", p);
        end
    endgenerate

    // Count how long each generator and the engine have waited for the datapath
    int need_run[NGEN];
    int request_run;
    logic [NGEN-1:0] need_ok /*verilator public_flat_rd*/;
    logic request_ok /*verilator public_flat_rd*/;

    always_ff @(posedge clk) begin
        for (int g = 0; g < NGEN; g++) begin
            need_run[g] <= (!rst_n || !gen_need[g] ||
                            (edge_valid && !edge_engine && edge_gen == g)) ? 0 : need_run[g] + 1;
        end
        request_run <= (!rst_n || !eng_request) ? 0 : request_run + 1;
    end

    always_comb begin
        for (int g = 0; g < NGEN; g++) need_ok[g] = need_run[g] <= EDGE_WAIT;
        request_ok = request_run <= NGEN + 1;
    end

    genvar g;
    generate
        for (g = 0; g < NGEN; g = g + 1) begin : g_gen
            assert property (need_ok[g])
                else $error("atw_io: generator %0d waited over %0d cycles for a sum", g,
                            EDGE_WAIT);
        end
    endgenerate

    assert property (request_ok)
        else $error("atw_io: alignment engine held a request over %0d cycles", NGEN + 1);

    // Hold a divide request until it is taken
    assert property ((div_req_valid && !div_req_ready) |=>
                     (div_req_valid && $stable(div_req_num) && $stable(div_req_den) &&
                      $stable(div_req_tag)))
        else $error("atw_io: divide request dropped or changed while waiting");
    assert property (div_req_valid |-> (div_req_den != 48'd0))
        else $error("atw_io: divide by zero requested");

    // Push events only into a FIFO with room
    assert property (fifo_push |-> fifo_in_ready)
        else $error("atw_io: event pushed into a full FIFO");

endmodule

bind atw_io atw_io_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_atw_io_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .gate_start   (gate_start),
    .gen_need     (gen_need),
    .edge_valid   (edge_valid),
    .edge_engine  (edge_engine),
    .edge_gen     (edge_gen),
    .eng_request  (eng_request),
    .div_req_valid(div_req_valid),
    .div_req_ready(div_req_ready),
    .div_req_num  (div_req_num),
    .div_req_den  (div_req_den),
    .div_req_tag  (div_req_tag),
    .fifo_push    (fifo_push),
    .fifo_in_ready(fifo_in_ready)
);

// Edge-time datapath checker

module atw_io_edge_chk #(
    parameter NUM_GEN = 8
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [$clog2(NUM_GEN+1)-1:0] slot_reg,
    input logic                       visit_issue,
    input logic [$clog2(NUM_GEN)-1:0] index,
    input logic                       first_valid_reg,
    input logic                       first_engine_reg,
    input logic [$clog2(NUM_GEN)-1:0] first_gen_reg,
    input logic                       second_valid_reg,
    input logic                       second_engine_reg,
    input logic [$clog2(NUM_GEN)-1:0] second_gen_reg,
    input logic                       third_valid_reg,
    input logic                       third_engine_reg,
    input logic [$clog2(NUM_GEN)-1:0] third_gen_reg,
    input logic                       result_valid_reg,
    input logic                       result_engine_reg,
    input logic [$clog2(NUM_GEN)-1:0] result_gen_reg,
    input logic [29:0]                result_ns_reg
);

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // Visit every slot in turn, the engine's last
    assert property ($past(rst_n) |-> slot_reg == (($past(slot_reg) == NUM_GEN) ? 0 : $past(slot_reg) + 1))
        else $error("atw_io_edge: slot %0d follows slot %0d", slot_reg, $past(slot_reg));
    assert property (slot_reg <= NUM_GEN)
        else $error("atw_io_edge: slot %0d out of range", slot_reg);

    // A generator's sum is back before its next slot, so it is never in
    // the datapath twice
    logic in_flight;
    always_comb begin
        in_flight = (first_valid_reg && !first_engine_reg && first_gen_reg == index) ||
                    (second_valid_reg && !second_engine_reg && second_gen_reg == index) ||
                    (third_valid_reg && !third_engine_reg && third_gen_reg == index) ||
                    (result_valid_reg && !result_engine_reg && result_gen_reg == index);
    end

    assert property (visit_issue |-> !in_flight)
        else $error("atw_io_edge: generator %0d visited with its sum in flight", index);

    // Results are whole nanoseconds below 10^9
    assert property (result_valid_reg |-> result_ns_reg < 30'd1000000000)
        else $error("atw_io_edge: result nanoseconds %0d out of range", result_ns_reg);

endmodule

bind atw_io_edge atw_io_edge_chk #(
    .NUM_GEN(NUM_GEN)
) u_atw_io_edge_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .slot_reg         (slot_reg),
    .visit_issue      (visit_issue),
    .index            (index),
    .first_valid_reg  (first_valid_reg),
    .first_engine_reg (first_engine_reg),
    .first_gen_reg    (first_gen_reg),
    .second_valid_reg (second_valid_reg),
    .second_engine_reg(second_engine_reg),
    .second_gen_reg   (second_gen_reg),
    .third_valid_reg  (third_valid_reg),
    .third_engine_reg (third_engine_reg),
    .third_gen_reg    (third_gen_reg),
    .result_valid_reg (result_valid_reg),
    .result_engine_reg(result_engine_reg),
    .result_gen_reg   (result_gen_reg),
    .result_ns_reg    (result_ns_reg)
);

// Generator edge checker

module atw_io_gen_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        armed_reg,
    input logic        head_valid_reg,
    input logic        tail_valid_reg,
    input logic        edge_take,
    input logic        rise_hit,
    input logic        fall_hit,
    input logic        start_reg
);

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // A sum never meets a waiting tail, so no edge is lost
    assert property (edge_take |-> !tail_valid_reg)
        else $error("atw_io_gen: next edge arrived with the tail full");

    // Edges are compared only while armed, and a tail waits only behind a head
    assert property (head_valid_reg |-> armed_reg)
        else $error("atw_io_gen: head edge valid while not armed");
    assert property (tail_valid_reg |-> head_valid_reg)
        else $error("atw_io_gen: tail edge without a head");
    assert property (!(rise_hit && fall_hit))
        else $error("atw_io_gen: rise and fall in one cycle");

    // A start lasts one cycle
    assert property (start_reg |=> !start_reg)
        else $error("atw_io_gen: start longer than one cycle");

endmodule

bind atw_io_gen atw_io_gen_chk u_atw_io_gen_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .armed_reg     (armed_reg),
    .head_valid_reg(head_valid_reg),
    .tail_valid_reg(tail_valid_reg),
    .edge_take     (edge_take),
    .rise_hit      (rise_hit),
    .fall_hit      (fall_hit),
    .start_reg     (start_reg)
);
