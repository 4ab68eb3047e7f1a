// Synchronous first-word-fall-through FIFO

module atw_fifo #(
    parameter WIDTH   = 8,
    parameter DEPTH   = 4,
    parameter LEVEL_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               clear,
    input  wire               s_valid,
    output wire               s_ready,
    input  wire [  WIDTH-1:0] s_data,
    output wire               m_valid,
    input  wire               m_ready,
    output wire [  WIDTH-1:0] m_data,
    output wire [LEVEL_W-1:0] level
);

    localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
    localparam BITS = WIDTH * DEPTH;
    localparam integer LAST = DEPTH - 1;
    localparam [PTR_W-1:0] LAST_PTR = LAST[PTR_W-1:0];

    reg  [  PTR_W-1:0] wr_ptr_reg;
    reg  [  PTR_W-1:0] wr_ptr_next;
    reg  [  PTR_W-1:0] rd_ptr_reg;
    reg  [  PTR_W-1:0] rd_ptr_next;
    reg  [LEVEL_W-1:0] level_reg;
    reg  [LEVEL_W-1:0] level_next;

    wire               push = s_valid && s_ready;
    wire               pop = m_valid && m_ready;

    // Refuse pushes in reset and while clearing, they would be lost
    assign s_ready = rst_n && !clear && (level_reg != DEPTH[LEVEL_W-1:0]);
    assign level   = level_reg;

    function [PTR_W-1:0] ptr_inc;
        input [PTR_W-1:0] ptr;
        begin
            if (ptr == LAST_PTR) begin
                ptr_inc = {PTR_W{1'b0}};
            end else begin
                ptr_inc = ptr + 1'b1;
            end
        end
    endfunction

    generate
        if (BITS <= 4096 || DEPTH < 4) begin : g_flops
            reg [WIDTH-1:0] mem[0:DEPTH-1];

            assign m_valid = (level_reg != {LEVEL_W{1'b0}});
            assign m_data  = mem[rd_ptr_reg];

            // Move the pointers and count
            always @(*) begin
                wr_ptr_next = wr_ptr_reg;
                rd_ptr_next = rd_ptr_reg;
                level_next  = level_reg;
                if (clear) begin
                    wr_ptr_next = {PTR_W{1'b0}};
                    rd_ptr_next = {PTR_W{1'b0}};
                    level_next  = {LEVEL_W{1'b0}};
                end else begin
                    if (push) begin
                        wr_ptr_next = ptr_inc(wr_ptr_reg);
                    end
                    if (pop) begin
                        rd_ptr_next = ptr_inc(rd_ptr_reg);
                    end
                    if (push && !pop) begin
                        level_next = level_reg + 1'b1;
                    end else if (pop && !push) begin
                        level_next = level_reg - 1'b1;
                    end
                end
            end

            always @(posedge clk) begin
                if (push) begin
                    mem[wr_ptr_reg] <= s_data;
                end
            end
        end else begin : g_ram
            // The RAM has one cycle of read latency, so up to two words wait
            // in an output stage ahead of it to keep one pop per cycle. While
            // the RAM holds a word, output stage plus read in flight hold two,
            // so m_valid is high whenever level is not zero.
            reg  [  WIDTH-1:0] head_reg;
            reg  [  WIDTH-1:0] head_next;
            reg  [  WIDTH-1:0] spare_reg;
            reg  [  WIDTH-1:0] spare_next;
            reg  [        1:0] out_count_reg;
            reg  [        1:0] out_count_next;
            reg                inflight_reg;
            reg                inflight_next;
            reg  [LEVEL_W-1:0] stored_reg;
            reg  [LEVEL_W-1:0] stored_next;
            reg                ram_write;
            reg                ram_read;
            reg                direct;
            reg  [        1:0] kept;
            wire [  WIDTH-1:0] ram_data;

            assign m_valid = (out_count_reg != 2'd0);
            assign m_data  = head_reg;

            // Route the push and refill the output stage
            always @(*) begin
                wr_ptr_next   = wr_ptr_reg;
                rd_ptr_next   = rd_ptr_reg;
                inflight_next = 1'b0;
                head_next     = head_reg;
                spare_next    = spare_reg;
                ram_write     = 1'b0;
                ram_read      = 1'b0;
                direct        = 1'b0;
                kept          = out_count_reg - {1'b0, pop};

                // Bypass the RAM while it is empty and the output stage has room
                if (push) begin
                    if (stored_reg == {LEVEL_W{1'b0}} && (kept + {1'b0, inflight_reg}) != 2'd2) begin
                        direct = 1'b1;
                    end else begin
                        ram_write   = 1'b1;
                        wr_ptr_next = ptr_inc(wr_ptr_reg);
                    end
                end

                if (stored_reg != {LEVEL_W{1'b0}} && (kept + {1'b0, inflight_reg}) != 2'd2) begin
                    ram_read      = 1'b1;
                    inflight_next = 1'b1;
                    rd_ptr_next   = ptr_inc(rd_ptr_reg);
                end

                stored_next = stored_reg;
                if (ram_write && !ram_read) begin
                    stored_next = stored_reg + 1'b1;
                end else if (ram_read && !ram_write) begin
                    stored_next = stored_reg - 1'b1;
                end

                // Shift the output stage, RAM word ahead of the bypassed push
                if (pop) begin
                    head_next = spare_reg;
                end
                if (inflight_reg) begin
                    if (kept == 2'd0) begin
                        head_next = ram_data;
                    end else begin
                        spare_next = ram_data;
                    end
                end
                if (direct) begin
                    if (kept == 2'd0 && !inflight_reg) begin
                        head_next = s_data;
                    end else begin
                        spare_next = s_data;
                    end
                end
                out_count_next = kept + {1'b0, inflight_reg} + {1'b0, direct};

                if (clear) begin
                    wr_ptr_next    = {PTR_W{1'b0}};
                    rd_ptr_next    = {PTR_W{1'b0}};
                    stored_next    = {LEVEL_W{1'b0}};
                    inflight_next  = 1'b0;
                    out_count_next = 2'd0;
                end
            end

            always @(*) begin
                level_next = stored_next + {{(LEVEL_W - 2) {1'b0}}, out_count_next};
                if (inflight_next) begin
                    level_next = level_next + 1'b1;
                end
            end

            always @(posedge clk) begin
                if (!rst_n) begin
                    stored_reg    <= {LEVEL_W{1'b0}};
                    inflight_reg  <= 1'b0;
                    out_count_reg <= 2'd0;
                end else begin
                    stored_reg    <= stored_next;
                    inflight_reg  <= inflight_next;
                    out_count_reg <= out_count_next;
                end
                head_reg  <= head_next;
                spare_reg <= spare_next;
            end

            atw_ram_2p #(
                .WIDTH(WIDTH),
                .DEPTH(DEPTH)
            ) u_ram (
                .clk    (clk),
                .wr_en  (ram_write && !clear),
                .wr_addr(wr_ptr_reg),
                .wr_data(s_data),
                .rd_en  (ram_read),
                .rd_addr(rd_ptr_reg),
                .rd_data(ram_data)
            );
        end
    endgenerate

    always @(posedge clk) begin
        if (!rst_n) begin
            wr_ptr_reg <= {PTR_W{1'b0}};
            rd_ptr_reg <= {PTR_W{1'b0}};
            level_reg  <= {LEVEL_W{1'b0}};
        end else begin
            wr_ptr_reg <= wr_ptr_next;
            rd_ptr_reg <= rd_ptr_next;
            level_reg  <= level_next;
        end
    end

endmodule
