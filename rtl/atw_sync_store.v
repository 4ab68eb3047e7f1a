// Atwater-PTP sync record store

`include "atw_defs.vh"

module atw_sync_store #(
    parameter NUM_PORTS    = 4,
    parameter NUM_DOMAINS  = 4,
    parameter PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    parameter DOM_INDEX_W  = (NUM_DOMAINS > 1) ? $clog2(NUM_DOMAINS) : 1,
    parameter TLV_W        = 144
) (
    input wire                                clk,
    input wire                                rst_n,
    input wire [               NUM_PORTS-1:0] port_rst,
    input wire [  NUM_PORTS*`ATW_EPOCH_W-1:0] port_epoch,
    input wire [             NUM_DOMAINS-1:0] dom_rst,
    input wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0] dom_epoch,

    // Records of the next job
    input  wire                    start,
    input  wire                    start_entry,
    input  wire                    start_slave,
    input  wire                    start_context,
    input  wire [ DOM_INDEX_W-1:0] start_dom,
    input  wire [PORT_INDEX_W-1:0] start_port,
    output wire                    start_ready,
    output wire                    loaded,

    // Whole-record writes of the jobs
    input  wire                     rec_write,
    input  wire [  DOM_INDEX_W-1:0] rec_dom,
    input  wire [ PORT_INDEX_W-1:0] rec_port,
    input  wire [    `ATW_TS_W-1:0] rec_ts,
    output wire                     rec_ready,
    input  wire                     accept,
    input  wire [`ATW_PORTID_W-1:0] acc_src,
    input  wire [    `ATW_TS_W-1:0] acc_t_local,
    input  wire [    `ATW_TS_W-1:0] acc_t_dom,
    input  wire [ `ATW_EPOCH_W-1:0] acc_step,
    input  wire [   `ATW_IVL_W-1:0] acc_corr,
    input  wire                     publish,
    input  wire [  DOM_INDEX_W-1:0] pub_dom,
    input  wire [ `ATW_EPOCH_W-1:0] pub_epoch,
    input  wire [   `ATW_WTS_W-1:0] pub_origin,
    input  wire [   `ATW_IVL_W-1:0] pub_corr,
    input  wire [        TLV_W-1:0] pub_tlv,
    input  wire [    `ATW_TS_W-1:0] pub_ref,

    // Working register
    output wire [    `ATW_TS_W-1:0] entry_ts,
    output wire [`ATW_PORTID_W-1:0] slave_src,
    output wire [    `ATW_TS_W-1:0] slave_t_local,
    output wire [    `ATW_TS_W-1:0] slave_t_dom,
    output wire [ `ATW_EPOCH_W-1:0] slave_step,
    output wire [   `ATW_IVL_W-1:0] slave_corr,
    output wire [   `ATW_WTS_W-1:0] context_origin,
    output wire [   `ATW_IVL_W-1:0] context_corr,
    output wire [        TLV_W-1:0] context_tlv,
    output wire [    `ATW_TS_W-1:0] context_ref
);

    localparam NP = NUM_PORTS;
    localparam ND = NUM_DOMAINS;
    localparam NDP = NUM_DOMAINS * NUM_PORTS;
    localparam PW = PORT_INDEX_W;
    localparam DIW = DOM_INDEX_W;
    localparam DPW = (NDP > 1) ? $clog2(NDP) : 1;
    localparam EW = `ATW_EPOCH_W;
    localparam TW = `ATW_TS_W;
    localparam IW = `ATW_IVL_W;
    localparam WW = `ATW_WTS_W;
    localparam SW = `ATW_PORTID_W;

    // Memory layout: one word per relay entry, then three per domain for the
    // slave record and three for the upstream context
    localparam WORD_W = 128;
    localparam RECORD_WORDS = 3;
    localparam RECORD_W = RECORD_WORDS * WORD_W;
    localparam SLAVE_BASE = NDP;
    localparam CONTEXT_BASE = NDP + RECORD_WORDS * ND;
    localparam DEPTH = NDP + 2 * RECORD_WORDS * ND;
    localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

    // Word slots of the working register
    localparam NUM_SLOTS = 1 + 2 * RECORD_WORDS;
    localparam SLOT_W = 3;
    localparam SLOT_ENTRY = 0;
    localparam SLOT_SLAVE = 1;
    localparam SLOT_CONTEXT = 1 + RECORD_WORDS;

    localparam SLAVE_USED = SW + 2 * TW + EW + IW;
    localparam CONTEXT_USED = WW + IW + TLV_W + TW;

    // Working register and the record each part holds
    reg  [   WORD_W-1:0] word_reg              [0:NUM_SLOTS-1];
    reg  [   WORD_W-1:0] word_next             [0:NUM_SLOTS-1];
    reg  [NUM_SLOTS-1:0] dirty_reg;
    reg  [NUM_SLOTS-1:0] dirty_next;
    reg                  entry_held_reg;
    reg                  entry_held_next;
    reg  [      DIW-1:0] entry_dom_reg;
    reg  [      DIW-1:0] entry_dom_next;
    reg  [       PW-1:0] entry_port_reg;
    reg  [       PW-1:0] entry_port_next;
    reg  [       EW-1:0] entry_port_epoch_reg;
    reg  [       EW-1:0] entry_port_epoch_next;
    reg  [       EW-1:0] entry_dom_epoch_reg;
    reg  [       EW-1:0] entry_dom_epoch_next;
    reg                  slave_held_reg;
    reg                  slave_held_next;
    reg  [      DIW-1:0] slave_dom_reg;
    reg  [      DIW-1:0] slave_dom_next;
    reg  [       EW-1:0] slave_epoch_reg;
    reg  [       EW-1:0] slave_epoch_next;
    reg                  context_held_reg;
    reg                  context_held_next;
    reg  [      DIW-1:0] context_dom_reg;
    reg  [      DIW-1:0] context_dom_next;
    reg  [       EW-1:0] context_epoch_reg;
    reg  [       EW-1:0] context_epoch_next;

    // Valid bit of every record
    reg  [      NDP-1:0] entry_valid_reg;
    reg  [      NDP-1:0] entry_valid_next;
    reg  [       ND-1:0] slave_valid_reg;
    reg  [       ND-1:0] slave_valid_next;
    reg  [       ND-1:0] context_valid_reg;
    reg  [       ND-1:0] context_valid_next;
    reg  [      NDP-1:0] entry_live;
    wire [       ND-1:0] dom_live;

    // Reads in flight
    reg  [NUM_SLOTS-1:0] plan_reg;
    reg  [NUM_SLOTS-1:0] plan_next;
    reg                  capture_reg;
    reg  [   SLOT_W-1:0] capture_slot_reg;

    // RAM port
    reg                  read_issue;
    reg  [   SLOT_W-1:0] read_slot;
    reg                  write_issue;
    reg  [   SLOT_W-1:0] write_slot;
    reg  [   ADDR_W-1:0] ram_addr;
    wire [   WORD_W-1:0] ram_rdata;

    wire [      DPW-1:0] held_index;
    wire                 entry_hit;
    wire                 slave_hit;
    wire                 context_hit;
    wire                 entry_read;
    wire                 slave_read;
    wire                 context_read;
    wire [NUM_SLOTS-1:0] start_plan;
    wire                 capture_live;
    wire [       EW-1:0] port_epoch_held;
    wire [       EW-1:0] entry_dom_epoch_held;
    wire [       EW-1:0] slave_epoch_held;
    wire [       EW-1:0] context_epoch_held;
    wire                 entry_current;
    wire                 slave_current;
    wire                 context_current;
    reg                  entry_left;
    reg                  slave_left;
    reg                  context_left;
    wire [ RECORD_W-1:0] accept_record;
    wire [ RECORD_W-1:0] publish_record;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [ RECORD_W-1:0] slave_record;
    wire [ RECORD_W-1:0] context_record;
    /* verilator lint_on UNUSEDSIGNAL */

    function automatic [DPW-1:0] entry_index;
        input [DIW-1:0] dom;
        input [PW-1:0] port;
        /* verilator lint_off UNUSEDSIGNAL */
        integer value;
        /* verilator lint_on UNUSEDSIGNAL */
        begin
            value       = {{(32 - DIW) {1'b0}}, dom} * NP + {{(32 - PW) {1'b0}}, port};
            entry_index = value[DPW-1:0];
        end
    endfunction

    function automatic [ADDR_W-1:0] record_addr;
        input integer base;
        input [DIW-1:0] dom;
        input integer word;
        /* verilator lint_off UNUSEDSIGNAL */
        integer value;
        /* verilator lint_on UNUSEDSIGNAL */
        begin
            value       = base + {{(32 - DIW) {1'b0}}, dom} * RECORD_WORDS + word;
            record_addr = value[ADDR_W-1:0];
        end
    endfunction

    function automatic [EW-1:0] port_epoch_of;
        input [PW-1:0] index;
        begin
            port_epoch_of = port_epoch[index*EW+:EW];
        end
    endfunction

    function automatic [EW-1:0] dom_epoch_of;
        input [DIW-1:0] index;
        begin
            dom_epoch_of = dom_epoch[index*EW+:EW];
        end
    endfunction

    // Records not in reset this cycle
    always @(*) begin : live
        integer d;
        integer p;

        for (d = 0; d < ND; d = d + 1) begin
            for (p = 0; p < NP; p = p + 1) begin
                entry_live[d*NP+p] = !port_rst[p] && !dom_rst[d];
            end
        end
    end

    assign dom_live = ~dom_rst;

    assign held_index = entry_index(entry_dom_reg, entry_port_reg);

    // Take a record from the working register when it already holds it
    assign entry_hit = entry_held_reg && (entry_dom_reg == start_dom)
        && (entry_port_reg == start_port);
    assign slave_hit = slave_held_reg && (slave_dom_reg == start_dom);
    assign context_hit = context_held_reg && (context_dom_reg == start_dom);
    assign entry_read = start_entry && !entry_hit;
    assign slave_read = start_slave && !slave_hit;
    assign context_read = start_context && !context_hit;
    assign start_plan = {{RECORD_WORDS{context_read}}, {RECORD_WORDS{slave_read}}, entry_read};

    // A read waits until every write-back has left, so it never meets one
    assign start_ready = (start_plan == {NUM_SLOTS{1'b0}}) || (dirty_reg == {NUM_SLOTS{1'b0}});
    assign loaded = (plan_reg == {NUM_SLOTS{1'b0}}) && !capture_reg;
    assign rec_ready = !dirty_reg[SLOT_ENTRY] || ((entry_dom_reg == rec_dom)
        && (entry_port_reg == rec_port));

    // Issue the lowest planned word, else write back the lowest dirty one
    always @(*) begin : port_pick
        integer                 s;
        reg     [NUM_SLOTS-1:0] issue_mask;

        issue_mask  = start ? start_plan : plan_reg;
        read_issue  = 1'b0;
        read_slot   = {SLOT_W{1'b0}};
        write_issue = 1'b0;
        write_slot  = {SLOT_W{1'b0}};
        for (s = NUM_SLOTS - 1; s >= 0; s = s - 1) begin
            if (issue_mask[s]) begin
                read_issue = 1'b1;
                read_slot  = s[SLOT_W-1:0];
            end
            if (dirty_reg[s]) begin
                write_issue = 1'b1;
                write_slot  = s[SLOT_W-1:0];
            end
        end
        if (read_issue) begin
            write_issue = 1'b0;
        end
        plan_next = issue_mask;
        if (read_issue) begin
            plan_next[read_slot] = 1'b0;
        end
    end

    // Address of the slot, from the record of this cycle's start
    always @(*) begin : port_addr
        reg [   DIW-1:0] slot_dom;
        reg [    PW-1:0] slot_port;
        reg [SLOT_W-1:0] slot;

        slot      = read_issue ? read_slot : write_slot;
        slot_dom  = entry_dom_next;
        slot_port = entry_port_next;
        if ({{(32 - SLOT_W) {1'b0}}, slot} >= SLOT_CONTEXT) begin
            ram_addr = record_addr(CONTEXT_BASE, context_dom_next,
                                   {{(32 - SLOT_W) {1'b0}}, slot} - SLOT_CONTEXT);
        end else if ({{(32 - SLOT_W) {1'b0}}, slot} >= SLOT_SLAVE) begin
            ram_addr = record_addr(SLAVE_BASE, slave_dom_next,
                                   {{(32 - SLOT_W) {1'b0}}, slot} - SLOT_SLAVE);
        end else begin
            ram_addr = {{(ADDR_W - DPW) {1'b0}}, entry_index(slot_dom, slot_port)};
        end
    end

    atw_ram_1p #(
        .WIDTH(WORD_W),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk  (clk),
        .en   (read_issue || write_issue),
        .we   (write_issue),
        .addr (ram_addr),
        .wdata(word_reg[write_slot]),
        .rdata(ram_rdata)
    );

    // A captured word of a record with its valid bit clear reads as zero
    assign capture_live = ({{(32 - SLOT_W) {1'b0}}, capture_slot_reg} >= SLOT_CONTEXT)
        ? (context_valid_reg[context_dom_reg] && dom_live[context_dom_reg])
        : ({{(32 - SLOT_W) {1'b0}}, capture_slot_reg} >= SLOT_SLAVE)
        ? (slave_valid_reg[slave_dom_reg] && dom_live[slave_dom_reg])
        : (entry_valid_reg[held_index] && entry_live[held_index]);

    // Epochs the held records' jobs read at their start, still current. A slave or
    // context record is written back within 60 cycles of its job's start, and sixteen
    // domain resets take at least 211. An entry word goes first, within 2 cycles of
    // its record, and sixteen port reset pulses take at least 31.
    assign entry_current = (entry_port_epoch_reg == port_epoch_held)
        && (entry_dom_epoch_reg == entry_dom_epoch_held);
    assign slave_current = slave_epoch_reg == slave_epoch_held;
    assign context_current = context_epoch_reg == context_epoch_held;
    assign port_epoch_held = port_epoch_of(entry_port_reg);
    assign entry_dom_epoch_held = dom_epoch_of(entry_dom_reg);
    assign slave_epoch_held = dom_epoch_of(slave_dom_reg);
    assign context_epoch_held = dom_epoch_of(context_dom_reg);

    assign accept_record = {
        {(RECORD_W - SLAVE_USED) {1'b0}}, acc_corr, acc_step, acc_t_dom, acc_t_local, acc_src
    };
    assign publish_record = {
        {(RECORD_W - CONTEXT_USED) {1'b0}}, pub_ref, pub_tlv, pub_corr, pub_origin
    };

    // Load, capture, write and bypass the working register
    always @(*) begin : work_next
        integer s;

        for (s = 0; s < NUM_SLOTS; s = s + 1) begin
            word_next[s] = word_reg[s];
        end
        dirty_next            = dirty_reg;
        entry_held_next       = entry_held_reg;
        entry_dom_next        = entry_dom_reg;
        entry_port_next       = entry_port_reg;
        entry_port_epoch_next = entry_port_epoch_reg;
        entry_dom_epoch_next  = entry_dom_epoch_reg;
        slave_held_next       = slave_held_reg;
        slave_dom_next        = slave_dom_reg;
        slave_epoch_next      = slave_epoch_reg;
        context_held_next     = context_held_reg;
        context_dom_next      = context_dom_reg;
        context_epoch_next    = context_epoch_reg;

        // Written words are clean unless written again below
        if (write_issue) begin
            dirty_next[write_slot] = 1'b0;
        end

        // Arriving word
        if (capture_reg) begin
            word_next[capture_slot_reg] = capture_live ? ram_rdata : {WORD_W{1'b0}};
        end

        // Start a job: take its epochs, and read each record not held
        if (start && start_entry) begin
            entry_held_next       = 1'b1;
            entry_dom_next        = start_dom;
            entry_port_next       = start_port;
            entry_port_epoch_next = port_epoch_of(start_port);
            entry_dom_epoch_next  = dom_epoch_of(start_dom);
        end
        if (start && start_slave) begin
            slave_held_next  = 1'b1;
            slave_dom_next   = start_dom;
            slave_epoch_next = dom_epoch_of(start_dom);
        end
        if (start && start_context) begin
            context_held_next  = 1'b1;
            context_dom_next   = start_dom;
            context_epoch_next = dom_epoch_of(start_dom);
        end

        // Two-step record of a relay entry
        if (rec_write) begin
            entry_held_next        = 1'b1;
            entry_dom_next         = rec_dom;
            entry_port_next        = rec_port;
            entry_port_epoch_next  = port_epoch_of(rec_port);
            entry_dom_epoch_next   = dom_epoch_of(rec_dom);
            word_next[SLOT_ENTRY]  = {{(WORD_W - TW) {1'b0}}, rec_ts};
            dirty_next[SLOT_ENTRY] = 1'b1;
        end

        // Accepted Sync into the slave record
        if (accept) begin
            for (s = 0; s < RECORD_WORDS; s = s + 1) begin
                word_next[SLOT_SLAVE+s]  = accept_record[s*WORD_W+:WORD_W];
                dirty_next[SLOT_SLAVE+s] = 1'b1;
            end
        end

        // Published upstream context
        if (publish) begin
            context_held_next  = 1'b1;
            context_dom_next   = pub_dom;
            context_epoch_next = pub_epoch;
            for (s = 0; s < RECORD_WORDS; s = s + 1) begin
                word_next[SLOT_CONTEXT+s]  = publish_record[s*WORD_W+:WORD_W];
                dirty_next[SLOT_CONTEXT+s] = 1'b1;
            end
        end

        // A reset also clears the held copy, so a load that spans it reads
        // the reset value in every word and not only in those after it
        if (!entry_live[entry_index(entry_dom_next, entry_port_next)]) begin
            word_next[SLOT_ENTRY] = {WORD_W{1'b0}};
        end
        if (!dom_live[slave_dom_next]) begin
            for (s = SLOT_SLAVE; s < SLOT_CONTEXT; s = s + 1) begin
                word_next[s] = {WORD_W{1'b0}};
            end
        end
        if (!dom_live[context_dom_next]) begin
            for (s = SLOT_CONTEXT; s < NUM_SLOTS; s = s + 1) begin
                word_next[s] = {WORD_W{1'b0}};
            end
        end
    end

    // A record turns valid with its last write-back, if no reset came since its job started
    always @(*) begin : valid_next
        entry_left         = dirty_next[SLOT_ENTRY];
        slave_left         = dirty_next[SLOT_CONTEXT-1:SLOT_SLAVE] != {RECORD_WORDS{1'b0}};
        context_left       = dirty_next[NUM_SLOTS-1:SLOT_CONTEXT] != {RECORD_WORDS{1'b0}};
        entry_valid_next   = entry_valid_reg;
        slave_valid_next   = slave_valid_reg;
        context_valid_next = context_valid_reg;

        if (write_issue && (write_slot == SLOT_ENTRY) && !entry_left && entry_current) begin
            entry_valid_next[held_index] = 1'b1;
        end
        if (write_issue && (write_slot == SLOT_CONTEXT - 1) && !slave_left && slave_current) begin
            slave_valid_next[slave_dom_reg] = 1'b1;
        end
        if (write_issue && (write_slot == NUM_SLOTS - 1) && !context_left && context_current) begin
            context_valid_next[context_dom_reg] = 1'b1;
        end

        // Resets of the record's port or domain
        entry_valid_next   = entry_valid_next & entry_live;
        slave_valid_next   = slave_valid_next & dom_live;
        context_valid_next = context_valid_next & dom_live;
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            dirty_reg         <= {NUM_SLOTS{1'b0}};
            entry_held_reg    <= 1'b0;
            entry_dom_reg     <= {DIW{1'b0}};
            entry_port_reg    <= {PW{1'b0}};
            slave_held_reg    <= 1'b0;
            slave_dom_reg     <= {DIW{1'b0}};
            context_held_reg  <= 1'b0;
            context_dom_reg   <= {DIW{1'b0}};
            entry_valid_reg   <= {NDP{1'b0}};
            slave_valid_reg   <= {ND{1'b0}};
            context_valid_reg <= {ND{1'b0}};
            plan_reg          <= {NUM_SLOTS{1'b0}};
            capture_reg       <= 1'b0;
            capture_slot_reg  <= {SLOT_W{1'b0}};
        end else begin
            dirty_reg         <= dirty_next;
            entry_held_reg    <= entry_held_next;
            entry_dom_reg     <= entry_dom_next;
            entry_port_reg    <= entry_port_next;
            slave_held_reg    <= slave_held_next;
            slave_dom_reg     <= slave_dom_next;
            context_held_reg  <= context_held_next;
            context_dom_reg   <= context_dom_next;
            entry_valid_reg   <= entry_valid_next;
            slave_valid_reg   <= slave_valid_next;
            context_valid_reg <= context_valid_next;
            plan_reg          <= plan_next;
            capture_reg       <= read_issue;
            capture_slot_reg  <= read_slot;
        end
    end

    // Datapath without reset, qualified by the held and valid bits above
    always @(posedge clk) begin : work_data
        integer s;

        for (s = 0; s < NUM_SLOTS; s = s + 1) begin
            word_reg[s] <= word_next[s];
        end
        entry_port_epoch_reg <= entry_port_epoch_next;
        entry_dom_epoch_reg  <= entry_dom_epoch_next;
        slave_epoch_reg      <= slave_epoch_next;
        context_epoch_reg    <= context_epoch_next;
    end

    assign slave_record = {word_reg[SLOT_SLAVE+2], word_reg[SLOT_SLAVE+1], word_reg[SLOT_SLAVE]};
    assign context_record = {
        word_reg[SLOT_CONTEXT+2], word_reg[SLOT_CONTEXT+1], word_reg[SLOT_CONTEXT]
    };

    assign entry_ts = word_reg[SLOT_ENTRY][TW-1:0];
    assign slave_src = slave_record[SW-1:0];
    assign slave_t_local = slave_record[SW+:TW];
    assign slave_t_dom = slave_record[SW+TW+:TW];
    assign slave_step = slave_record[SW+2*TW+:EW];
    assign slave_corr = slave_record[SW+2*TW+EW+:IW];
    assign context_origin = context_record[WW-1:0];
    assign context_corr = context_record[WW+:IW];
    assign context_tlv = context_record[WW+IW+:TLV_W];
    assign context_ref = context_record[WW+IW+TLV_W+:TW];

endmodule
