// Timestamp store in single-port RAM

module atw_tsu_store #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 16,
    parameter LEVEL_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               clear,
    input  wire               s_valid,
    output wire               s_ready,
    input  wire [  WIDTH-1:0] s_data,
    input  wire               s_commit,
    output wire               m_valid,
    input  wire               m_ready,
    output wire [  WIDTH-1:0] m_data,
    output wire [LEVEL_W-1:0] level
);

    localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
    localparam integer LAST = DEPTH - 1;
    localparam [PTR_W-1:0] LAST_PTR = LAST[PTR_W-1:0];
    localparam [LEVEL_W-1:0] ONE = 1;

    reg  [  PTR_W-1:0] wr_ptr_reg;
    reg  [  PTR_W-1:0] wr_ptr_next;
    reg  [  PTR_W-1:0] rd_ptr_reg;
    reg  [  PTR_W-1:0] rd_ptr_next;
    reg  [LEVEL_W-1:0] level_reg;
    reg  [LEVEL_W-1:0] level_next;
    reg                head_reg;
    reg                head_next;
    reg                fetch;
    reg  [  PTR_W-1:0] fetch_ptr;

    wire               write = s_valid && s_ready;
    wire               push = s_commit && !clear;
    wire               pop = head_reg && m_ready;
    wire [  PTR_W-1:0] ram_addr = write ? wr_ptr_reg : fetch_ptr;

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

    // Refuse writes in reset, while clearing and while full
    assign s_ready = rst_n && !clear && (level_reg != DEPTH[LEVEL_W-1:0]);
    assign level   = level_reg;

    // A write fills the slot after the last entry and s_commit appends it,
    // in the write cycle or later, so an entry can wait for its frame to end.
    // The caller commits only a slot it has written since the last commit.
    //
    // The RAM output register holds the head entry, so a pop fetches the
    // next one in the same cycle to keep one pop per cycle. A write takes the
    // single port first and delays a fetch by one cycle.
    assign m_valid = head_reg;

    // Fetch the head entry
    always @(*) begin
        fetch     = 1'b0;
        fetch_ptr = rd_ptr_reg;
        if (!clear && !write) begin
            if (!head_reg) begin
                fetch = (level_reg != {LEVEL_W{1'b0}});
            end else if (pop) begin
                fetch     = (level_reg > ONE);
                fetch_ptr = ptr_inc(rd_ptr_reg);
            end
        end
    end

    // Move the pointers and count
    always @(*) begin
        wr_ptr_next = wr_ptr_reg;
        rd_ptr_next = rd_ptr_reg;
        level_next  = level_reg;
        head_next   = head_reg;
        if (clear) begin
            wr_ptr_next = {PTR_W{1'b0}};
            rd_ptr_next = {PTR_W{1'b0}};
            level_next  = {LEVEL_W{1'b0}};
            head_next   = 1'b0;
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
            if (fetch) begin
                head_next = 1'b1;
            end else if (pop) begin
                head_next = 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            wr_ptr_reg <= {PTR_W{1'b0}};
            rd_ptr_reg <= {PTR_W{1'b0}};
            level_reg  <= {LEVEL_W{1'b0}};
            head_reg   <= 1'b0;
        end else begin
            wr_ptr_reg <= wr_ptr_next;
            rd_ptr_reg <= rd_ptr_next;
            level_reg  <= level_next;
            head_reg   <= head_next;
        end
    end

    atw_ram_1p #(
        .WIDTH      (WIDTH),
        .DEPTH      (DEPTH),
        .FORCE_MACRO(1)
    ) u_ram (
        .clk  (clk),
        .en   (write || fetch),
        .we   (write),
        .addr (ram_addr),
        .wdata(s_data),
        .rdata(m_data)
    );

endmodule
