// Descriptor store unit testbench

`timescale 1ns / 1ps
`include "atw_defs.vh"

module tb_desc;

    localparam int NC = `ATW_NUM_CLASSES;
    localparam int WW = `ATW_DESC_WORD_W;
    localparam int MW = `ATW_DESC_MAX_W;
    localparam int EW = `ATW_EPOCH_W;
    localparam int DEPTH = `ATW_CLASS_FIFO_DEPTH;
    localparam int CYCLES = 200_000;

    logic                    clk = 1'b0;
    logic                    rst_n = 1'b0;
    logic                    port_rst = 1'b0;
    logic [EW-1:0]           port_epoch = '0;
    logic [NC-1:0]           class_room;
    logic                    s_open = 1'b0;
    logic                    s_open_accept;
    logic                    s_word_valid = 1'b0;
    logic [`ATW_DESC_STRIDE_W-1:0] s_word_index = '0;
    logic [WW-1:0]           s_word_data = '0;
    logic                    s_close = 1'b0;
    logic                    s_keep = 1'b0;
    logic [1:0]              s_class = '0;
    logic [NC-1:0]           desc_valid;
    logic [NC-1:0]           desc_req = '0;
    logic [NC-1:0]           desc_grant;
    logic [NC-1:0]           desc_word_valid;
    logic [WW-1:0]           desc_word_data;
    logic                    desc_word_last;
    logic                    desc_word_drop;
    logic                    epoch_drop;
    logic                    desc_step_moved;
    logic                    desc_dom_moved;
    logic [EW-1:0]           desc_step_epoch;
    logic [EW-1:0]           desc_dom_epoch;

    longint cycle = 0;
    int     errors = 0;

    always #6.25 clk = ~clk;

    atw_desc_store dut (
        .clk            (clk),
        .rst_n          (rst_n),
        .port_rst       (port_rst),
        .port_epoch     (port_epoch),
        .dom_epoch      ('0),
        .dom_step_epoch ('0),
        .dom_stepped    ('0),
        .dom_rst_rise   ('0),
        .class_room     (class_room),
        .s_open         (s_open),
        .s_open_accept  (s_open_accept),
        .s_word_valid   (s_word_valid),
        .s_word_index   (s_word_index),
        .s_word_data    (s_word_data),
        .s_word_dom     ('0),
        .s_close        (s_close),
        .s_keep         (s_keep),
        .s_class        (s_class),
        .desc_valid     (desc_valid),
        .desc_req       (desc_req),
        .desc_grant     (desc_grant),
        .desc_word_valid(desc_word_valid),
        .desc_word_data (desc_word_data),
        .desc_word_last (desc_word_last),
        .desc_word_drop (desc_word_drop),
        .desc_step_moved(desc_step_moved),
        .desc_dom_moved (desc_dom_moved),
        .desc_step_epoch(desc_step_epoch),
        .desc_dom_epoch (desc_dom_epoch),
        .epoch_drop     (epoch_drop)
    );

    function automatic int words_of(int c);
        case (c)
            `ATW_CLASS_PDELAY: return `ATW_DP_WORDS;
            `ATW_CLASS_SYNC:   return `ATW_DS_WORDS;
            default:           return `ATW_DA_WORDS;
        endcase
    endfunction

    function automatic void error(string text);
        errors++;
        if (errors <= 20) $display("ERROR: cycle %0d: %s", cycle, text);
    endfunction

    // Reference: what each class holds, in order, and the slot being written
    logic [MW-1:0] expected[NC][$];
    logic [MW-1:0] written_data;
    bit            writing;

    // Engines: request, grant and the words of the read in progress
    bit            engine_wait[NC];
    bit            reading[NC];
    bit            reset_seen[NC];
    int            word_count[NC];
    logic [MW-1:0] read_expect[NC];
    logic [MW-1:0] read_data[NC];

    int accepted;
    int refused;
    int returned;
    int delivered;
    int dropped_read;
    int cleared;
    int epoch_count;
    int drops_expected;
    int full_seen[NC];

    logic [MW-1:0] next_data;
    int            next_class;
    bit            want_push;

    // Offer a descriptor every 31 cycles or more, a burst of resets now and then
    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (rst_n) begin
            // Domain epochs never advance here, so no descriptor is marked
            if (desc_step_moved || desc_dom_moved) error("descriptor marked stale without an epoch advance");

            // Classes visible to the engines
            for (int c = 0; c < NC; c++) begin
                if (desc_valid[c] != (expected[c].size() > 0))
                    error($sformatf("class %0d valid %0b, reference holds %0d", c, desc_valid[c],
                                    expected[c].size()));
            end

            // Score the open, words and close of this cycle against the reference
            if (s_open) begin
                if (s_open_accept != (!port_rst && (!writing || s_close)))
                    error($sformatf("open accepted %0b with a slot open %0b", s_open_accept, writing));
            end
            if (s_word_valid && writing && !port_rst) begin
                written_data[s_word_index*WW+:WW] = s_word_data;
            end
            if (s_close && writing && !port_rst) begin
                int level;
                bit room;
                level = expected[s_class].size();
                room = level < DEPTH;
                if (class_room[s_class] != room)
                    error($sformatf("class %0d room %0b, reference level %0d", s_class,
                                    class_room[s_class], level));
                if (!s_keep) begin
                    returned++;
                end else if (room) begin
                    accepted++;
                    expected[s_class].push_back(written_data);
                end else begin
                    refused++;
                    full_seen[s_class]++;
                end
                writing = 0;
            end
            if (s_open && s_open_accept) begin
                writing = 1;
                written_data = '0;
            end
            if (port_rst) begin
                for (int c = 0; c < NC; c++) begin
                    cleared += expected[c].size();
                    expected[c].delete();
                    if (reading[c]) reset_seen[c] = 1;
                end
                writing = 0;
            end

            // Grants and words
            for (int c = 0; c < NC; c++) begin
                if (desc_grant[c]) begin
                    if (!desc_req[c]) error($sformatf("class %0d granted without a request", c));
                    if (expected[c].size() == 0) begin
                        error($sformatf("class %0d granted while empty", c));
                    end else begin
                        read_expect[c] = expected[c].pop_front();
                    end
                    reading[c] = 1;
                    reset_seen[c] = port_rst;
                    word_count[c] = 0;
                    desc_req[c] <= 0;
                    engine_wait[c] = 0;
                end else if (desc_word_valid[c]) begin
                    if (!reading[c]) error($sformatf("class %0d word without a read", c));
                    read_data[c][word_count[c]*WW+:WW] = desc_word_data;
                    word_count[c]++;
                    if (port_rst) reset_seen[c] = 1;
                    if (desc_word_last != (word_count[c] == words_of(c)))
                        error($sformatf("class %0d last flag %0b at word %0d", c, desc_word_last,
                                        word_count[c]));
                    if (desc_word_last) begin
                        reading[c] = 0;
                        if (desc_word_drop != reset_seen[c])
                            error($sformatf("class %0d drop %0b, port reset during read %0b", c,
                                            desc_word_drop, reset_seen[c]));
                        if (desc_word_drop) begin
                            dropped_read++;
                            drops_expected++;
                        end else begin
                            delivered++;
                            for (int k = 0; k < words_of(c); k++) begin
                                if (read_data[c][k*WW+:WW] != read_expect[c][k*WW+:WW])
                                    error($sformatf("class %0d word %0d read %h, written %h", c, k,
                                                    read_data[c][k*WW+:WW], read_expect[c][k*WW+:WW]));
                            end
                        end
                    end
                end else if (reading[c]) begin
                    error($sformatf("class %0d word %0d missing after the grant", c, word_count[c]));
                end
            end
            if (epoch_drop) epoch_count++;

            // Engines ask for the head at random, slowly in every other phase so the classes fill,
            // and withdraw when the class empties
            for (int c = 0; c < NC; c++) begin
                if (engine_wait[c] && !desc_valid[c]) begin
                    engine_wait[c] = 0;
                    desc_req[c] <= 0;
                end else if (!engine_wait[c] && !reading[c] && desc_valid[c] &&
                             $urandom_range(999) < (((cycle / 20000) % 2 == 1) ? 2 : 400)) begin
                    engine_wait[c] = 1;
                    desc_req[c] <= 1;
                end
            end
        end
    end

    // Descriptor source and port resets: a slot is opened at a frame start,
    // its words are written in any order with gaps, and it is closed at
    // least 31 cycles after the open, kept or returned
    initial begin
        int order[$];
        int c;
        logic [MW-1:0] data;
        repeat (5) @(posedge clk);
        rst_n <= 1;
        while (cycle < CYCLES) begin
            c = $urandom_range(NC - 1);
            for (int k = 0; k < MW / 32; k++) data[k*32+:32] = $urandom;
            @(posedge clk);
            s_open <= 1;
            @(posedge clk);
            s_open <= 0;
            order.delete();
            for (int k = 0; k < words_of(c); k++) order.push_back(k);
            order.shuffle();
            for (int n = 0; n < 31; n++) begin
                s_word_valid <= 0;
                if (order.size() != 0 && $urandom_range(99) < 40) begin
                    int k;
                    k = order.pop_front();
                    s_word_valid <= 1;
                    s_word_index <= `ATW_DESC_STRIDE_W'(k);
                    s_word_data <= data[k*WW+:WW];
                end
                if (!port_rst && $urandom_range(999) < 2) begin
                    port_rst <= 1;
                    port_epoch <= port_epoch + 1'b1;
                end else if (port_rst && $urandom_range(3) == 0) begin
                    port_rst <= 0;
                end
                @(posedge clk);
            end
            // Write the remaining words, the last one with the close
            while (order.size() != 0) begin
                int k;
                k = order.pop_front();
                s_word_valid <= 1;
                s_word_index <= `ATW_DESC_STRIDE_W'(k);
                s_word_data <= data[k*WW+:WW];
                if (order.size() == 0) break;
                @(posedge clk);
            end
            s_close <= 1;
            s_keep <= ($urandom_range(99) < 90);
            s_class <= 2'(c);
            @(posedge clk);
            s_close <= 0;
            s_word_valid <= 0;
        end
        s_open <= 0;
        s_close <= 0;
        s_word_valid <= 0;
        port_rst <= 0;
        repeat (400) @(posedge clk);

        $display("desc: %0d accepted, %0d refused (full %0d/%0d/%0d), %0d returned unwritten, %0d delivered, %0d dropped in a read, %0d cleared by reset",
                 accepted, refused, full_seen[0], full_seen[1], full_seen[2], returned, delivered,
                 dropped_read, cleared);
        if (accepted != delivered + dropped_read + cleared)
            error($sformatf("%0d accepted, %0d accounted for", accepted, delivered + dropped_read + cleared));
        if (epoch_count != drops_expected)
            error($sformatf("epoch drop counted %0d times, %0d reads dropped", epoch_count, drops_expected));
        if (dropped_read == 0) error("no port reset landed inside a read");
        if (full_seen[0] == 0 || full_seen[1] == 0 || full_seen[2] == 0) error("a class never filled");
        if (returned == 0) error("no slot was returned unwritten");
        if (delivered < 1000) error($sformatf("only %0d descriptors delivered", delivered));
        if (errors == 0) $display("TEST PASSED");
        else $display("TEST FAILED: %0d errors", errors);
        $finish;
    end

endmodule
