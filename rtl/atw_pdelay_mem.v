// Atwater-PTP peer delay state memory

`include "atw_defs.vh"

module atw_pdelay_mem #(
    parameter NUM_PORTS    = 4,
    parameter PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    parameter WINDOW_W     = 342,
    parameter REFERENCE_W  = 231,
    parameter WORD_W       = 256
) (
    input wire                              clk,
    input wire                              rst_n,
    input wire [             NUM_PORTS-1:0] port_rst,
    input wire [NUM_PORTS*`ATW_EPOCH_W-1:0] port_epoch,
    input wire                              select_write,

    // Exchange and Follow_Up words from the sequencer
    input wire                    exchange_write,
    input wire [PORT_INDEX_W-1:0] exchange_write_port,
    input wire [             1:0] exchange_write_index,
    input wire [      WORD_W-1:0] exchange_write_data,
    input wire [ 4*NUM_PORTS-1:0] exchange_valid,

    // Follow_Up body read of the responder
    input  wire                    body_read,
    input  wire [PORT_INDEX_W-1:0] body_read_port,
    output wire                    body_read_grant,
    output wire [      WORD_W-1:0] body_read_data,

    // Calculator job
    input  wire                    job_start,
    input  wire [PORT_INDEX_W-1:0] job_start_port,
    input  wire                    job_end,
    output wire                    mem_ready,

    // Exchange words of the job port as they are read
    output wire              exchange_return,
    output wire [       1:0] exchange_return_index,
    output wire [WORD_W-1:0] exchange_data,

    // Window of the job port
    input  wire                window_load,
    input  wire [WINDOW_W-1:0] window_next,
    output wire [WINDOW_W-1:0] window,
    output wire                window_current,

    // Reference exchange of the job port
    input  wire                   reference_load,
    input  wire [REFERENCE_W-1:0] reference_next,
    output wire [REFERENCE_W-1:0] reference,

    // Divide operands of the job port and their read for the divider
    input  wire                    divide_load,
    input  wire [           127:0] divide_next,
    output wire                    divide_written,
    output wire [PORT_INDEX_W-1:0] divide_written_port,
    input  wire                    divide_read,
    input  wire [PORT_INDEX_W-1:0] divide_read_port,
    output wire                    divide_read_grant,
    output wire                    divide_read_valid,
    output wire [           127:0] divide_read_data
);

    localparam NP = NUM_PORTS;
    localparam EW = `ATW_EPOCH_W;
    localparam DW = WORD_W;
    localparam INDEX_W = 3;
    localparam WINDOW_WORDS = (WINDOW_W + DW - 1) / DW;
    localparam RESULT_WORDS = WINDOW_WORDS + (REFERENCE_W + DW - 1) / DW;
    localparam RW = RESULT_WORDS * DW;
    localparam REFERENCE_LSB = WINDOW_WORDS * DW;
    localparam ADDR_W = PORT_INDEX_W + INDEX_W;
    localparam integer RESULT_LAST_WORD = RESULT_WORDS - 1;
    localparam integer DIVIDE_INDEX = RESULT_WORDS;
    localparam integer EXCHANGE_INDEX = RESULT_WORDS + 1;
    localparam integer EXCHANGE_LAST_WORD = EXCHANGE_INDEX + 2;
    localparam [INDEX_W-1:0] WINDOW_END = WINDOW_WORDS[INDEX_W-1:0];
    localparam [INDEX_W-1:0] DIVIDE_WORD = DIVIDE_INDEX[INDEX_W-1:0];
    localparam [INDEX_W-1:0] EXCHANGE_FIRST = EXCHANGE_INDEX[INDEX_W-1:0];
    localparam [INDEX_W-1:0] RESULT_LAST = RESULT_LAST_WORD[INDEX_W-1:0];
    localparam [INDEX_W-1:0] EXCHANGE_LAST = EXCHANGE_LAST_WORD[INDEX_W-1:0];
    localparam [1:0] FOLLOW_UP_WORD = 2'd3;
    localparam [RW-1:0] USED_BITS = {
        {(RW - REFERENCE_LSB - REFERENCE_W) {1'b0}},
        {REFERENCE_W{1'b1}},
        {(REFERENCE_LSB - WINDOW_W) {1'b0}},
        {WINDOW_W{1'b1}}
    };

    // Valid bits of the result records per port
    reg  [          NP-1:0] window_valid_reg;
    reg  [          NP-1:0] window_valid_next;
    reg  [          NP-1:0] reference_valid_reg;
    reg  [          NP-1:0] reference_valid_next;

    // Working register and its job
    reg  [          RW-1:0] work_reg;
    reg  [          RW-1:0] work_next;
    reg                     held_reg;
    reg  [PORT_INDEX_W-1:0] port_reg;
    reg  [          EW-1:0] epoch_reg;
    reg                     reset_seen_reg;
    reg                     reset_seen_next;
    reg                     select_seen_reg;
    reg                     select_seen_next;
    wire                    bypass;
    wire                    job_live;

    // Read of the records
    reg                     load_reg;
    reg                     load_next;
    reg  [     INDEX_W-1:0] load_index_reg;
    reg  [     INDEX_W-1:0] load_index_next;
    reg                     return_reg;
    reg  [     INDEX_W-1:0] return_index_reg;
    reg                     return_valid;
    wire                    load_issue;
    wire [             1:0] return_exchange;

    // Read of a Follow_Up word
    reg  [PORT_INDEX_W-1:0] body_port_reg;

    // Divide operands
    reg  [           127:0] divide_reg;
    reg  [          NP-1:0] divide_valid_reg;
    reg  [          NP-1:0] divide_valid_next;
    reg                     drain_divide_reg;
    reg  [PORT_INDEX_W-1:0] divide_port_reg;
    wire [     INDEX_W-1:0] drain_last;

    // Write-back of the result record
    reg                     drain_reg;
    reg                     drain_next;
    reg  [     INDEX_W-1:0] drain_index_reg;
    reg  [     INDEX_W-1:0] drain_index_next;
    reg  [PORT_INDEX_W-1:0] drain_port_reg;
    wire                    drain_issue;

    // Memory port
    wire                    ram_en;
    wire                    ram_we;
    reg  [      ADDR_W-1:0] ram_addr;
    reg  [          DW-1:0] ram_wdata;
    wire [          DW-1:0] ram_rdata;

    function automatic [EW-1:0] epoch_of;
        input [PORT_INDEX_W-1:0] index;
        begin
            epoch_of = port_epoch[index*EW+:EW];
        end
    endfunction

    // Reuse the working register when the job names the record it holds
    assign bypass = held_reg && (port_reg == job_start_port);

    // A write-back counts only while the port is as the job read it
    assign job_live = (epoch_reg == epoch_of(port_reg)) && !port_rst[port_reg] && !reset_seen_reg;

    // The sequencer writes first, then come the body read, the divide read,
    // the write-back and the calculator's reads
    assign body_read_grant = body_read && !exchange_write;
    assign divide_read_grant = divide_read && !exchange_write && !body_read;
    assign drain_issue = drain_reg && !exchange_write && !body_read && !divide_read;
    assign load_issue = load_reg && !drain_reg && !exchange_write && !body_read && !divide_read;
    assign drain_last = drain_divide_reg ? DIVIDE_WORD : RESULT_LAST;
    assign mem_ready = !load_reg && !return_reg && !drain_reg;

    // Look up the valid bit of the returned word
    assign return_exchange = return_index_reg[1:0] - EXCHANGE_FIRST[1:0];

    always @(*) begin
        if (return_index_reg < WINDOW_END) begin
            return_valid = window_valid_reg[port_reg];
        end else if (return_index_reg < EXCHANGE_FIRST) begin
            return_valid = reference_valid_reg[port_reg];
        end else begin
            return_valid = exchange_valid[port_reg*4+return_exchange];
        end
    end

    // Sequence the reads and the write-back
    always @(*) begin
        load_next        = load_reg;
        load_index_next  = load_index_reg;
        drain_next       = drain_reg;
        drain_index_next = drain_index_reg;

        // Skip the result words of a record held in the working register
        if (job_start) begin
            load_next       = 1'b1;
            load_index_next = bypass ? EXCHANGE_FIRST : {INDEX_W{1'b0}};
        end else if (load_issue) begin
            load_index_next = (load_index_reg == RESULT_LAST) ? EXCHANGE_FIRST : load_index_reg + 1'b1;
            if (load_index_reg == EXCHANGE_LAST) begin
                load_next = 1'b0;
            end
        end

        if (job_end) begin
            drain_next       = 1'b1;
            drain_index_next = {INDEX_W{1'b0}};
        end else if (drain_issue) begin
            drain_index_next = drain_index_reg + 1'b1;
            if (drain_index_reg == drain_last) begin
                drain_next = 1'b0;
            end
        end
    end

    // Load, bypass and update the working register
    always @(*) begin : record_update
        integer w;

        work_next = work_reg;

        // A record read with its valid bit clear is the reset value
        for (w = 0; w < RESULT_WORDS; w = w + 1) begin
            if (return_reg && (return_index_reg == w[INDEX_W-1:0])) begin
                work_next[w*DW+:DW] = return_valid ? ram_rdata : {DW{1'b0}};
            end
        end

        if (job_start && bypass) begin
            if (!window_valid_reg[job_start_port]) begin
                work_next[REFERENCE_LSB-1:0] = {REFERENCE_LSB{1'b0}};
            end
            if (!reference_valid_reg[job_start_port]) begin
                work_next[RW-1:REFERENCE_LSB] = {(RW - REFERENCE_LSB) {1'b0}};
            end
        end

        if (window_load) begin
            work_next[WINDOW_W-1:0] = window_next;
        end
        if (reference_load) begin
            work_next[REFERENCE_LSB+:REFERENCE_W] = reference_next;
        end

        // Keep no flops for the padding of the words
        work_next = work_next & USED_BITS;
    end

    // Track clears between the read and the write-back
    always @(*) begin
        reset_seen_next  = reset_seen_reg || port_rst[port_reg];
        select_seen_next = select_seen_reg || select_write;
        if (job_start) begin
            reset_seen_next = port_rst[job_start_port];
        end

        // The push rebuilds the window from what is valid at the push
        if (job_start || window_load) begin
            select_seen_next = select_write;
        end
    end

    // Set and clear the valid bits
    always @(*) begin : valid_update
        integer p;

        window_valid_next    = window_valid_reg;
        reference_valid_next = reference_valid_reg;
        divide_valid_next    = divide_valid_reg;

        if (job_end && job_live) begin
            reference_valid_next[port_reg] = 1'b1;
            if (divide_load) begin
                divide_valid_next[port_reg] = 1'b1;
            end
            if (!select_seen_reg && !select_write) begin
                window_valid_next[port_reg] = 1'b1;
            end
        end

        for (p = 0; p < NP; p = p + 1) begin
            if (select_write) begin
                window_valid_next[p] = 1'b0;
            end
            if (port_rst[p]) begin
                window_valid_next[p]    = 1'b0;
                reference_valid_next[p] = 1'b0;
                divide_valid_next[p]    = 1'b0;
            end
        end
    end

    // Control registers
    always @(posedge clk) begin
        if (!rst_n) begin
            window_valid_reg    <= {NP{1'b0}};
            reference_valid_reg <= {NP{1'b0}};
            held_reg            <= 1'b0;
            port_reg            <= {PORT_INDEX_W{1'b0}};
            epoch_reg           <= {EW{1'b0}};
            reset_seen_reg      <= 1'b0;
            select_seen_reg     <= 1'b0;
            load_reg            <= 1'b0;
            load_index_reg      <= {INDEX_W{1'b0}};
            return_reg          <= 1'b0;
            return_index_reg    <= {INDEX_W{1'b0}};
            drain_reg           <= 1'b0;
            drain_index_reg     <= {INDEX_W{1'b0}};
            drain_port_reg      <= {PORT_INDEX_W{1'b0}};
            body_port_reg       <= {PORT_INDEX_W{1'b0}};
            divide_valid_reg    <= {NP{1'b0}};
            drain_divide_reg    <= 1'b0;
            divide_port_reg     <= {PORT_INDEX_W{1'b0}};
        end else begin
            divide_valid_reg <= divide_valid_next;
            if (body_read_grant) begin
                body_port_reg <= body_read_port;
            end
            if (divide_read_grant) begin
                divide_port_reg <= divide_read_port;
            end
            window_valid_reg    <= window_valid_next;
            reference_valid_reg <= reference_valid_next;
            reset_seen_reg      <= reset_seen_next;
            select_seen_reg     <= select_seen_next;
            load_reg            <= load_next;
            load_index_reg      <= load_index_next;
            return_reg          <= load_issue;
            return_index_reg    <= load_index_reg;
            drain_reg           <= drain_next;
            drain_index_reg     <= drain_index_next;
            if (job_start) begin
                held_reg  <= 1'b1;
                port_reg  <= job_start_port;
                epoch_reg <= epoch_of(job_start_port);
            end
            if (job_end) begin
                drain_port_reg   <= port_reg;
                drain_divide_reg <= divide_load;
            end
        end
    end

    // Datapath without reset
    always @(posedge clk) begin
        work_reg <= work_next;
        if (divide_load) begin
            divide_reg <= divide_next;
        end
    end

    // Drive the memory port
    assign ram_en = exchange_write || body_read || divide_read || drain_issue || load_issue;
    assign ram_we = exchange_write || drain_issue;

    always @(*) begin
        if (exchange_write) begin
            ram_addr = {exchange_write_port, EXCHANGE_FIRST + {1'b0, exchange_write_index}};
        end else if (body_read) begin
            ram_addr = {body_read_port, EXCHANGE_FIRST + {1'b0, FOLLOW_UP_WORD}};
        end else if (divide_read) begin
            ram_addr = {divide_read_port, DIVIDE_WORD};
        end else if (drain_reg) begin
            ram_addr = {drain_port_reg, drain_index_reg};
        end else begin
            ram_addr = {port_reg, load_index_reg};
        end
    end

    always @(*) begin
        if (exchange_write) begin
            ram_wdata = exchange_write_data;
        end else if (drain_index_reg == DIVIDE_WORD) begin
            ram_wdata = {{(DW - 128) {1'b0}}, divide_reg};
        end else begin
            ram_wdata = work_reg[drain_index_reg[1:0]*DW+:DW];
        end
    end

    // Place every state record in one memory, a macro at every size
    atw_ram_1p #(
        .WIDTH      (DW),
        .DEPTH      (NP << INDEX_W),
        .FORCE_MACRO(1)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(ram_wdata),
        .rdata(ram_rdata)
    );

    assign exchange_return = return_reg && (return_index_reg >= EXCHANGE_FIRST);
    assign exchange_return_index = return_exchange;
    assign exchange_data = return_valid ? ram_rdata : {DW{1'b0}};
    assign divide_written = drain_issue && (drain_index_reg == DIVIDE_WORD)
        && divide_valid_reg[drain_port_reg] && !port_rst[drain_port_reg];
    assign divide_written_port = drain_port_reg;
    assign divide_read_valid = divide_valid_reg[divide_port_reg];
    assign divide_read_data = divide_read_valid ? ram_rdata[127:0] : 128'd0;
    assign body_read_data = exchange_valid[body_port_reg*4+FOLLOW_UP_WORD] ? ram_rdata : {DW{1'b0}};
    assign window = work_reg[WINDOW_W-1:0];
    assign window_current = window_valid_reg[port_reg];
    assign reference = work_reg[REFERENCE_LSB+:REFERENCE_W];

endmodule
