// Descriptor store proof harness

`include "atw_defs.vh"

module atw_desc_store_fv #(
    parameter CHECK_DATA  = 0,
    parameter NUM_DOMAINS = 2
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        port_rst,
    input wire [    `ATW_EPOCH_W-1:0] port_epoch,
    input wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0] dom_epoch,
    input wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0] dom_step_epoch,
    input wire [     NUM_DOMAINS-1:0] dom_stepped,
    input wire [     NUM_DOMAINS-1:0] dom_rst_rise,
    input wire                        s_open,
    input wire                        s_word_valid,
    input wire [`ATW_DESC_STRIDE_W-1:0] s_word_index,
    input wire [ `ATW_DESC_WORD_W-1:0] s_word_data,
    input wire [       `ATW_DOM_W-1:0] s_word_dom,
    input wire                        s_close,
    input wire                        s_keep,
    input wire [                 1:0] s_class,
    input wire [`ATW_NUM_CLASSES-1:0] desc_req,
    input wire                        mark,
    input wire [`ATW_DESC_SLOT_W+`ATW_DESC_STRIDE_W-1:0] watch
);

    localparam NC = `ATW_NUM_CLASSES;
    localparam NS = `ATW_DESC_SLOTS;
    localparam SW = `ATW_DESC_SLOT_W;
    localparam WW = `ATW_DESC_WORD_W;
    localparam EW = `ATW_EPOCH_W;
    localparam DEPTH = `ATW_CLASS_FIFO_DEPTH;
    localparam PTR_W = $clog2(DEPTH);
    localparam LEVEL_W = $clog2(DEPTH + 1);
    localparam XW = `ATW_DESC_STRIDE_W;
    localparam ND = NUM_DOMAINS;
    localparam DMW = `ATW_DOM_W;

    wire [NC-1:0] class_room;
    wire [NC-1:0] desc_valid;
    wire [NC-1:0] desc_grant;
    wire [NC-1:0] desc_word_valid;
    wire [WW-1:0] desc_word_data;
    wire          desc_word_last;
    wire          desc_word_drop;
    wire          epoch_drop;
    wire          s_open_accept;
    wire          desc_step_moved;
    wire          desc_dom_moved;
    wire [EW-1:0] desc_step_epoch;
    wire [EW-1:0] desc_dom_epoch;

    atw_desc_store #(
        .NUM_DOMAINS(ND)
    ) dut (
        .clk            (clk),
        .rst_n          (rst_n),
        .port_rst       (port_rst),
        .port_epoch     (port_epoch),
        .dom_epoch      (dom_epoch),
        .dom_step_epoch (dom_step_epoch),
        .dom_stepped    (dom_stepped),
        .dom_rst_rise   (dom_rst_rise),
        .class_room     (class_room),
        .s_open         (s_open),
        .s_open_accept  (s_open_accept),
        .s_word_valid   (s_word_valid),
        .s_word_index   (s_word_index),
        .s_word_data    (s_word_data),
        .s_word_dom     (s_word_dom),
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

    // Words of a class
    function [7:0] words_of;
        input [1:0] class_index;
        begin
            case (class_index)
                `ATW_CLASS_PDELAY: words_of = `ATW_DP_WORDS;
                `ATW_CLASS_SYNC:   words_of = `ATW_DS_WORDS;
                default:           words_of = `ATW_DA_WORDS;
            endcase
        end
    endfunction

    // Start in reset
    reg started_reg = 1'b0;

    always @(posedge clk) begin
        started_reg <= 1'b1;
    end

    // The parser names one of the three classes and a configured domain
    always @(*) begin
        if (!started_reg) begin
            assume (!rst_n);
        end
        assume (s_class < NC);
        assume ({{(32 - DMW) {1'b0}}, s_word_dom} < ND);
    end

    // An engine holds its request until the grant, or until its class empties
    reg [NC-1:0] req_held_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            req_held_reg <= {NC{1'b0}};
        end else begin
            req_held_reg <= desc_req & ~desc_grant;
        end
    end

    always @(*) begin
        if (started_reg && rst_n) begin
            assume ((req_held_reg & desc_valid & ~desc_req) == {NC{1'b0}});
        end
    end

    wire checking = started_reg && rst_n;

    // Follow the open slot from the interface: a close keeps it when its
    // class has room, and a slot can open in the cycle of a close
    reg  wr_on_reg;
    wire close = s_close && wr_on_reg && !port_rst;
    wire open = s_open && s_open_accept;

    always @(posedge clk) begin
        if (!rst_n || port_rst) begin
            wr_on_reg <= 1'b0;
        end else if (open) begin
            wr_on_reg <= 1'b1;
        end else if (close) begin
            wr_on_reg <= 1'b0;
        end
    end

    // Count the queued descriptors of each class
    reg [8*NC-1:0] count_reg;
    integer c;
    wire push = close && s_keep && (count_reg[8*s_class+:8] < DEPTH);

    always @(posedge clk) begin
        for (c = 0; c < NC; c = c + 1) begin
            if (!rst_n || port_rst) begin
                count_reg[8*c+:8] <= 8'd0;
            end else begin
                count_reg[8*c+:8] <= count_reg[8*c+:8] + {7'd0, push && (s_class == c)} -
                    {7'd0, desc_grant[c]};
            end
        end
    end

    // Follow each read from its grant to its last word
    reg          rd_on_reg;
    reg [   7:0] rd_left_reg;
    reg [   1:0] rd_class_reg;
    reg [EW-1:0] rd_epoch_reg;
    reg          rd_stale_reg;
    reg [SW-1:0] rd_slot_reg;
    wire         rd_end = rd_on_reg && (rd_left_reg == 8'd1);
    wire [1:0]   grant_class = desc_grant[2] ? 2'd2 : desc_grant[1] ? 2'd1 : 2'd0;

    always @(posedge clk) begin
        if (!rst_n) begin
            rd_on_reg <= 1'b0;
        end else if (|desc_grant) begin
            rd_on_reg    <= 1'b1;
            rd_left_reg  <= words_of(grant_class);
            rd_class_reg <= grant_class;
            rd_epoch_reg <= port_epoch;
            rd_stale_reg <= 1'b0;
            rd_slot_reg  <= dut.head_slot;
        end else if (rd_on_reg) begin
            rd_on_reg    <= !rd_end;
            rd_left_reg  <= rd_left_reg - 8'd1;
            rd_stale_reg <= rd_stale_reg || port_rst;
        end
    end

    // Follow one chosen descriptor through write, queue and read
    localparam [1:0] T_IDLE = 2'd0;
    localparam [1:0] T_WRITE = 2'd1;
    localparam [1:0] T_QUEUED = 2'd2;
    localparam [1:0] T_READ = 2'd3;

    reg  [     1:0] track_reg;
    reg  [  SW-1:0] track_slot_reg;
    reg  [     1:0] track_class_reg;
    reg  [     7:0] ahead_reg;
    reg             freed_check_reg;
    wire [     7:0] track_count = count_reg[8*track_class_reg+:8];
    wire [PTR_W-1:0] track_head = dut.head_reg[track_class_reg*PTR_W+:PTR_W];
    wire [PTR_W-1:0] track_pos = track_head + ahead_reg[PTR_W-1:0];
    wire [  SW-1:0] track_queued = dut.queue_reg[({30'd0, track_class_reg} * DEPTH + {30'd0, track_pos}) * SW+:SW];

    always @(posedge clk) begin
        freed_check_reg <= 1'b0;
        if (!rst_n) begin
            track_reg <= T_IDLE;
        end else begin
            case (track_reg)
                T_IDLE: begin
                    if (open && mark) begin
                        track_reg      <= T_WRITE;
                        track_slot_reg <= dut.alloc_slot;
                    end
                end
                T_WRITE: begin
                    if (port_rst) begin
                        track_reg <= T_IDLE;
                    end else if (push) begin
                        track_reg       <= T_QUEUED;
                        track_class_reg <= s_class;
                        ahead_reg       <= count_reg[8*s_class+:8] - {7'd0, desc_grant[s_class]};
                    end else if (close) begin
                        track_reg       <= T_IDLE;
                        freed_check_reg <= 1'b1;
                    end
                end
                T_QUEUED: begin
                    if (port_rst) begin
                        track_reg <= T_IDLE;
                    end else if (desc_grant[track_class_reg]) begin
                        if (ahead_reg == 8'd0) begin
                            track_reg <= T_READ;
                        end else begin
                            ahead_reg <= ahead_reg - 8'd1;
                        end
                    end
                end
                default: begin
                    if (rd_end) begin
                        track_reg       <= T_IDLE;
                        freed_check_reg <= 1'b1;
                    end
                end
            endcase
        end
    end

    // Keep the epoch advances of every domain from the open of the chosen
    // descriptor, a step in the open cycle included, and the domain its
    // word 0 names
    reg  [  ND-1:0] track_step_reg;
    reg  [  ND-1:0] track_rst_reg;
    reg  [ DMW-1:0] track_dom_reg;
    reg             track_dom_valid_reg;
    reg  [ND*EW-1:0] last_epoch_reg;
    reg  [ND*EW-1:0] last_step_epoch_reg;
    wire [     7:0] out_word = words_of(rd_class_reg) - rd_left_reg;
    wire            track_first = (track_reg == T_READ) && (out_word == 8'd0);

    always @(posedge clk) begin
        last_epoch_reg      <= dom_epoch;
        last_step_epoch_reg <= dom_step_epoch;
        track_step_reg      <= track_step_reg | dom_stepped;
        track_rst_reg  <= track_rst_reg | dom_rst_rise;
        if ((track_reg == T_IDLE) && open && mark) begin
            track_step_reg      <= dom_stepped;
            track_rst_reg       <= {ND{1'b0}};
            track_dom_valid_reg <= 1'b0;
        end
        if (dut.wr_en && (track_reg == T_WRITE) && (s_word_index == {XW{1'b0}})) begin
            track_dom_reg       <= s_word_dom;
            track_dom_valid_reg <= 1'b1;
        end
    end

    // Mark the queue entries between head and tail
    reg [NC*DEPTH-1:0] queued;
    integer i;
    integer q;

    always @(*) begin
        for (q = 0; q < NC; q = q + 1) begin
            for (i = 0; i < DEPTH; i = i + 1) begin
                queued[q*DEPTH+i] = ({1'b0, i[PTR_W-1:0] - dut.head_reg[q*PTR_W+:PTR_W]} <
                                     dut.level_reg[q*LEVEL_W+:LEVEL_W]);
            end
        end
    end

    // Place every slot: free, queued, under write or under read
    localparam PLACES = NC * DEPTH + 4;

    reg [PLACES*NS-1:0] places;

    function one_place;
        input [PLACES-1:0] place;
        begin
            one_place = (place != {PLACES{1'b0}}) && ((place & (place - 1'b1)) == {PLACES{1'b0}});
        end
    endfunction

    reg [NS-1:0] under_read;
    integer s;

    always @(*) begin
        for (s = 0; s < NS; s = s + 1) begin
            for (i = 0; i < NC * DEPTH; i = i + 1) begin
                places[s*PLACES+i] = queued[i] && (dut.queue_reg[i*SW+:SW] == s);
            end
            places[s*PLACES+NC*DEPTH]   = dut.free_reg[s];
            places[s*PLACES+NC*DEPTH+1] = dut.wr_busy_reg && (dut.wr_slot_reg == s);
            places[s*PLACES+NC*DEPTH+2] = dut.rd_busy_reg && (dut.rd_slot_reg == s);
            places[s*PLACES+NC*DEPTH+3] = dut.out_valid_reg && dut.out_last_reg && (dut.out_slot_reg == s);
            under_read[s] = places[s*PLACES+NC*DEPTH+2] || places[s*PLACES+NC*DEPTH+3];
        end
    end

    // Watch one word of the memory, the same row in the SRAM model. The data
    // checks name the one-row model, so they exist only where data is checked.
    generate
        if (CHECK_DATA) begin : g_data
            reg [SW+XW-1:0] watch_reg;
            reg [   WW-1:0] shadow_reg;
            reg             shadow_valid_reg = 1'b0;

            always @(posedge clk) begin
                watch_reg <= watch;
                if (dut.wr_en && ({dut.wr_slot_reg, s_word_index} == watch)) begin
                    shadow_valid_reg <= 1'b1;
                    shadow_reg       <= s_word_data;
                end
            end

            always @(*) begin
                if (started_reg) begin
                    assume (watch == watch_reg);
                end
            end

            // Pick the macro of the store's depth
            wire [WW-1:0] row_data;

            if ((NS << XW) <= 64) begin : g_64
                always @(*) begin
                    assume (dut.u_ram.g_macro.g_bank[0].g_col[0].g_64.u_sram.watch_row ==
                            {{(6 - SW - XW) {1'b0}}, watch});
                end
                assign row_data = dut.u_ram.g_macro.g_bank[0].g_col[0].g_64.u_sram.row_reg[WW-1:0];
            end else begin : g_256
                always @(*) begin
                    assume (dut.u_ram.g_macro.g_bank[0].g_col[0].g_256.u_sram.watch_row ==
                            {{(8 - SW - XW) {1'b0}}, watch});
                end
                assign row_data = dut.u_ram.g_macro.g_bank[0].g_col[0].g_256.u_sram.row_reg[WW-1:0];
            end

            wire [  SW-1:0] watch_slot = watch[SW+XW-1:XW];
            wire [  XW-1:0] watch_word = watch[XW-1:0];
            wire            watched = (track_reg != T_IDLE) && (track_slot_reg == watch_slot);
            wire            pend_watch = dut.u_ram.g_macro.pend_valid_reg && (dut.u_ram.g_macro.pend_addr_reg == watch);

            // Keep the watched word as the chosen descriptor writes it
            reg             word_written_reg;
            reg  [  WW-1:0] word_data_reg;

            always @(posedge clk) begin
                if ((track_reg == T_IDLE) && open && mark) begin
                    word_written_reg <= 1'b0;
                end
                if (dut.wr_en && watched && (track_reg == T_WRITE) && (s_word_index == watch_word)) begin
                    word_written_reg <= 1'b1;
                    word_data_reg    <= s_word_data;
                end
            end

            // Check the words of the chosen descriptor, and the memory also in reset
            always @(*) begin
                if (started_reg) begin
                    if (pend_watch) begin
                        assert (shadow_valid_reg && (dut.u_ram.g_macro.pend_data_reg == shadow_reg));
                    end else if (shadow_valid_reg) begin
                        assert (row_data == shadow_reg);
                    end
                end
                if (checking) begin
                    if (watched && word_written_reg) begin
                        assert (shadow_valid_reg && (shadow_reg == word_data_reg));
                    end
                    if (watched && (track_reg == T_READ) && (out_word == watch_word) && word_written_reg) begin
                        assert (desc_word_data == word_data_reg);
                    end
                end
            end
        end
    endgenerate

    // Check queues, reads, slots and the chosen descriptor
    always @(*) begin
        if (checking) begin
            // Room, level and queue depth per class
            for (c = 0; c < NC; c = c + 1) begin
                assert (count_reg[8*c+:8] <= DEPTH);
                assert ({5'd0, dut.level_reg[c*LEVEL_W+:LEVEL_W]} == count_reg[8*c+:8]);
                assert (desc_valid[c] == (count_reg[8*c+:8] != 8'd0));
                assert (class_room[c] == (count_reg[8*c+:8] != DEPTH));
            end

            // A slot asked for with none open, or in the cycle of a close, is
            // found while the queued slots, two under read and the one under
            // write leave one free, which at the product sizes (16 slots, 12
            // queued) is always
            if (s_open && !port_rst && (!wr_on_reg || close) &&
                (count_reg[7:0] + count_reg[15:8] + count_reg[23:16] + 8'd3 < NS)) begin
                assert (s_open_accept && dut.alloc_found);
            end
            if (s_open_accept) begin
                assert (s_open && !port_rst && (!wr_on_reg || close));
            end
            assert (dut.wr_busy_reg == wr_on_reg);

            // Grant only a requested, waiting class with the read port idle
            assert ((desc_grant & ~(desc_req & desc_valid)) == {NC{1'b0}});
            assert ((desc_grant & (desc_grant - 1'b1)) == {NC{1'b0}});
            if (|desc_grant) begin
                assert (!port_rst);
                assert (!rd_on_reg || rd_end);
            end

            // Words follow the grant, one per cycle, last and drop on the last
            assert (desc_word_valid == (rd_on_reg ? (3'b001 << rd_class_reg) : 3'b000));
            assert (desc_word_last == rd_end);
            assert (desc_word_drop == (rd_end && (rd_stale_reg || port_rst || (port_epoch != rd_epoch_reg))));
            if (rd_on_reg) begin
                assert (under_read[rd_slot_reg]);
            end

            // Every slot in exactly one place, no write to a slot under read
            for (s = 0; s < NS; s = s + 1) begin
                assert (one_place(places[s*PLACES+:PLACES]));
                if (!dut.free_reg[s] && dut.free_next[s]) begin
                    assert ((dut.out_valid_reg && dut.out_last_reg && (dut.out_slot_reg == s)) ||
                            (port_rst && !(dut.rd_busy_reg && (dut.rd_slot_reg == s))) ||
                            (close && !push && (dut.wr_slot_reg == s)));
                end
            end
            if (dut.wr_busy_reg) begin
                assert (!under_read[dut.wr_slot_reg]);
            end

            // Sequencer state against the interface, to make the proof inductive
            if (wr_on_reg) begin
                assert (!dut.free_reg[dut.wr_slot_reg]);
            end
            assert (dut.out_valid_reg == rd_on_reg);
            assert (dut.rd_busy_reg == (rd_on_reg && (rd_left_reg != 8'd1)));
            if (rd_on_reg) begin
                assert ((rd_left_reg != 8'd0) && (rd_left_reg <= words_of(rd_class_reg)));
                assert (dut.out_class_reg == rd_class_reg);
                assert (dut.out_last_reg == rd_end);
                assert (dut.out_slot_reg == rd_slot_reg);
                assert (dut.rd_epoch_reg == rd_epoch_reg);
                assert (dut.rd_stale_reg == rd_stale_reg);
            end
            if (dut.rd_busy_reg) begin
                assert (dut.rd_slot_reg == rd_slot_reg);
                assert (dut.rd_class_reg == rd_class_reg);
                assert ({4'd0, dut.rd_word_reg} == words_of(rd_class_reg) - rd_left_reg + 8'd1);
            end
            assert (dut.u_read_arb.pointer_reg < NC);
            assert (!rd_on_reg || (rd_class_reg < NC));
            assert ((track_reg == T_IDLE) || (track_reg == T_WRITE) || (track_class_reg < NC));

            // The chosen descriptor keeps its slot and its place in its class
            if (track_reg == T_WRITE) begin
                assert (wr_on_reg);
                assert (dut.wr_slot_reg == track_slot_reg);
            end
            if (track_reg == T_QUEUED) begin
                assert (ahead_reg < track_count);
                assert (track_queued == track_slot_reg);
                if (desc_grant[track_class_reg] && (ahead_reg == 8'd0)) begin
                    assert (dut.head_slot == track_slot_reg);
                end
            end
            if (track_reg == T_READ) begin
                assert (rd_on_reg && (rd_class_reg == track_class_reg));
                assert (rd_slot_reg == track_slot_reg);
                assert (!dut.free_reg[track_slot_reg]);
            end

            // Flag word 0 of the chosen descriptor when its domain advanced
            // after the open, and no other word
            if (desc_step_moved || desc_dom_moved) begin
                assert (rd_on_reg && (out_word == 8'd0));
            end
            if (track_first && track_dom_valid_reg) begin
                assert (desc_step_moved == track_step_reg[track_dom_reg]);
                assert (desc_dom_moved == track_rst_reg[track_dom_reg]);
            end

            // Offer the domain's epochs of the grant cycle, half a wrap away
            if (track_first && track_dom_valid_reg) begin
                assert (desc_step_epoch ==
                        (last_step_epoch_reg[track_dom_reg*EW+:EW] ^ {1'b1, {(EW - 1) {1'b0}}}));
                assert (desc_dom_epoch ==
                        (last_epoch_reg[track_dom_reg*EW+:EW] ^ {1'b1, {(EW - 1) {1'b0}}}));
            end

            // Epoch flags against the chosen descriptor, to make the proof inductive
            if (track_reg == T_WRITE) begin
                assert (dut.wr_step_moved_reg == track_step_reg);
                assert (dut.wr_dom_moved_reg == track_rst_reg);
            end
            if ((track_reg != T_IDLE) && track_dom_valid_reg) begin
                assert ({{(32 - DMW) {1'b0}}, track_dom_reg} < ND);
                assert (dut.slot_dom_reg[track_slot_reg*DMW+:DMW] == track_dom_reg);
                assert (dut.slot_step_moved_reg[track_slot_reg] == track_step_reg[track_dom_reg]);
                assert (dut.slot_dom_moved_reg[track_slot_reg] == track_rst_reg[track_dom_reg]);
            end
            if (track_first) begin
                assert (dut.out_slot_reg == track_slot_reg);
            end

            // Free the slot in the cycle after its last word
            if (freed_check_reg) begin
                assert (dut.free_reg[track_slot_reg]);
            end
        end
    end

endmodule
