// Engine front end proof harness

`include "atw_defs.vh"

module atw_eng_front_fv #(
    parameter NUM_PORTS  = 2,
    parameter NUM_WORK   = 1,
    parameter DESC_WORDS = 2,
    parameter GRANT_WAIT = 1,
    parameter JOB_CYCLES = 3,
    parameter REC_W      = 4
) (
    input wire                                  clk,
    input wire                                  rst_n,
    input wire [                 NUM_PORTS-1:0] port_rst,
    input wire [                 NUM_PORTS-1:0] s_desc_valid,
    input wire [                 NUM_PORTS-1:0] s_desc_grant,
    input wire [NUM_PORTS*`ATW_DESC_WORD_W-1:0] s_desc_word_data,
    input wire [                 NUM_PORTS-1:0] s_desc_word_drop,
    input wire [                 NUM_PORTS-1:0] s_rec_valid,
    input wire [           NUM_PORTS*REC_W-1:0] s_rec_data,
    input wire [                  NUM_WORK-1:0] work_req,
    input wire                                  m_item_ready,
    input wire [                             2:0] watch_index
);

    localparam NP = NUM_PORTS;
    localparam NC = NUM_WORK + 2;
    localparam PORT_INDEX_W = (NP > 1) ? $clog2(NP) : 1;
    localparam DESC_W = DESC_WORDS * `ATW_DESC_WORD_W;

    // Service bound of the engine front end section
    localparam FETCH = 2 + DESC_WORDS + GRANT_WAIT;
    localparam TURN = NC * JOB_CYCLES + FETCH;
    localparam PORT_TURN = NP * TURN;

    // A record is offered in the cycle after the landing buffer has room
    localparam REC_TURN = PORT_TURN + 1;

    wire [        NP-1:0] s_desc_req;
    wire [        NP-1:0] s_rec_ready;
    wire                  m_item_valid;
    wire [        NC-1:0] m_item_kind;
    wire [PORT_INDEX_W-1:0] m_item_port;
    wire [    DESC_W-1:0] m_item_desc;
    wire [     REC_W-1:0] m_item_rec;
    wire                  m_item_stale;

    // Words of each port's descriptor read, driven by the store model below
    reg  [        NP-1:0] word_valid;
    reg  [        NP-1:0] word_last;

    atw_eng_front #(
        .NUM_PORTS (NP),
        .NUM_WORK  (NUM_WORK),
        .DESC_W    (DESC_W),
        .DESC_WORDS(DESC_WORDS),
        .REC_W     (REC_W)
    ) dut (
        .clk              (clk),
        .rst_n            (rst_n),
        .port_rst         (port_rst),
        .s_desc_valid     (s_desc_valid),
        .s_desc_req       (s_desc_req),
        .s_desc_grant     (s_desc_grant),
        .s_desc_word_valid(word_valid),
        .s_desc_word_data (s_desc_word_data),
        .s_desc_word_last (word_last),
        .s_desc_word_drop (s_desc_word_drop),
        .s_rec_valid      (s_rec_valid),
        .s_rec_data       (s_rec_data),
        .s_rec_ready      (s_rec_ready),
        .work_req         (work_req),
        .m_item_valid     (m_item_valid),
        .m_item_ready     (m_item_ready),
        .m_item_kind      (m_item_kind),
        .m_item_port      (m_item_port),
        .m_item_desc      (m_item_desc),
        .m_item_rec       (m_item_rec),
        .m_item_stale     (m_item_stale)
    );

    // Start in reset
    reg started_reg = 1'b0;

    always @(posedge clk) begin
        started_reg <= 1'b1;
    end

    wire checking = started_reg && rst_n;

    // Model each port's descriptor store: a grant within GRANT_WAIT cycles of
    // the request, then DESC_WORDS words on consecutive cycles
    reg [8*NP-1:0] read_left_reg;
    reg [8*NP-1:0] grant_wait_reg;
    integer p;

    always @(posedge clk) begin
        for (p = 0; p < NP; p = p + 1) begin
            if (!rst_n) begin
                read_left_reg[8*p+:8]  <= 8'd0;
                grant_wait_reg[8*p+:8] <= 8'd0;
            end else begin
                if (s_desc_grant[p]) begin
                    read_left_reg[8*p+:8] <= DESC_WORDS;
                end else if (read_left_reg[8*p+:8] != 8'd0) begin
                    read_left_reg[8*p+:8] <= read_left_reg[8*p+:8] - 8'd1;
                end
                if (s_desc_req[p] && s_desc_valid[p] && !s_desc_grant[p]) begin
                    grant_wait_reg[8*p+:8] <= grant_wait_reg[8*p+:8] + 8'd1;
                end else begin
                    grant_wait_reg[8*p+:8] <= 8'd0;
                end
            end
        end
    end

    always @(*) begin
        for (p = 0; p < NP; p = p + 1) begin
            word_valid[p] = (read_left_reg[8*p+:8] != 8'd0);
            word_last[p]  = (read_left_reg[8*p+:8] == 8'd1);
        end
    end

    // Model the engine: it takes the next item at most JOB_CYCLES after the last
    reg [7:0] since_take_reg;
    wire      engine_take = m_item_valid && m_item_ready;

    always @(posedge clk) begin
        if (!rst_n) begin
            since_take_reg <= JOB_CYCLES;
        end else if (engine_take) begin
            since_take_reg <= 8'd1;
        end else if (since_take_reg < JOB_CYCLES) begin
            since_take_reg <= since_take_reg + 8'd1;
        end
    end

    always @(*) begin
        if (!started_reg) begin
            assume (!rst_n);
        end
        for (p = 0; p < NP; p = p + 1) begin
            if (s_desc_grant[p]) begin
                assume (s_desc_req[p] && s_desc_valid[p] && (read_left_reg[8*p+:8] == 8'd0));
            end
            if (s_desc_req[p] && s_desc_valid[p] && (grant_wait_reg[8*p+:8] >= GRANT_WAIT)) begin
                assume (s_desc_grant[p]);
            end
            if (s_desc_word_drop[p]) begin
                assume (word_last[p]);
            end
        end
        if (m_item_valid && (since_take_reg >= JOB_CYCLES)) begin
            assume (m_item_ready);
        end
    end

    // Class requests and takes as the engine front end section names them, the record class
    // with a record landed or popped
    wire [NC-1:0] class_wants = {work_req, |s_desc_valid, dut.rec_any};
    wire [NC-1:0] class_taken = dut.take ? dut.class_grant : {NC{1'b0}};
    wire [NP-1:0] desc_taken = (dut.take && dut.class_grant[1]) ? dut.desc_grant : {NP{1'b0}};

    // Count the cycles each class, record and descriptor has waited
    reg [16*NC-1:0] class_wait_reg;
    reg [16*NP-1:0] rec_wait_reg;
    reg [16*NP-1:0] desc_wait_reg;
    integer k;

    always @(posedge clk) begin
        for (k = 0; k < NC; k = k + 1) begin
            if (!rst_n || !class_wants[k] || class_taken[k]) begin
                class_wait_reg[16*k+:16] <= 16'd0;
            end else if (class_wait_reg[16*k+:16] != 16'hFFFF) begin
                class_wait_reg[16*k+:16] <= class_wait_reg[16*k+:16] + 16'd1;
            end
        end
        for (p = 0; p < NP; p = p + 1) begin
            if (!rst_n || !s_rec_valid[p] || s_rec_ready[p]) begin
                rec_wait_reg[16*p+:16] <= 16'd0;
            end else if (rec_wait_reg[16*p+:16] != 16'hFFFF) begin
                rec_wait_reg[16*p+:16] <= rec_wait_reg[16*p+:16] + 16'd1;
            end
            if (!rst_n || !s_desc_valid[p] || desc_taken[p]) begin
                desc_wait_reg[16*p+:16] <= 16'd0;
            end else if (desc_wait_reg[16*p+:16] != 16'hFFFF) begin
                desc_wait_reg[16*p+:16] <= desc_wait_reg[16*p+:16] + 16'd1;
            end
        end
    end

    // Check the service bounds
    always @(*) begin
        if (checking) begin
            for (k = 0; k < NC; k = k + 1) begin
                assert (class_wait_reg[16*k+:16] <= TURN);
            end
            for (p = 0; p < NP; p = p + 1) begin
                assert (rec_wait_reg[16*p+:16] <= REC_TURN);
                assert (desc_wait_reg[16*p+:16] <= PORT_TURN);
            end
        end
    end

    // Every popped record reaches the engine once and in order: count the records popped and
    // taken as items, modulo 8 as at most three are held, and keep the data of the last pop
    // with a chosen count to compare with its item
    reg [2:0] popped_reg;
    reg [2:0] taken_reg;
    wire      pop = |(s_rec_valid & s_rec_ready);
    wire      rec_taken = engine_take && m_item_kind[0];
    wire [2:0] held = {1'd0, dut.land_count_reg} + {2'd0, m_item_valid && m_item_kind[0]};

    always @(posedge clk) begin
        if (!rst_n) begin
            popped_reg <= 3'd0;
            taken_reg  <= 3'd0;
        end else begin
            popped_reg <= popped_reg + {2'd0, pop};
            taken_reg  <= taken_reg + {2'd0, rec_taken};
        end
    end

    reg [2:0]       watch_index_reg;
    reg [REC_W-1:0] watch_data_reg;
    reg             watch_popped_reg;

    always @(posedge clk) begin
        watch_index_reg <= watch_index;
        if (!rst_n) begin
            watch_popped_reg <= 1'b0;
        end else if (pop && (popped_reg == watch_index)) begin
            watch_popped_reg <= 1'b1;
            watch_data_reg   <= s_rec_data[dut.rec_sel_port_reg*REC_W+:REC_W];
        end
    end

    // Note every reset of the watched record's port from its pop to its load
    // into the item register, which the item must carry as stale
    reg [           2:0] loaded_reg;
    reg [PORT_INDEX_W-1:0] watch_port_reg;
    reg                  watch_reset_reg;
    reg                  watch_loaded_reg;
    wire                 rec_load = dut.take && dut.class_grant[0];

    always @(posedge clk) begin
        if (!rst_n) begin
            loaded_reg       <= 3'd0;
            watch_loaded_reg <= 1'b0;
        end else begin
            loaded_reg <= loaded_reg + {2'd0, rec_load};
            if (pop && (popped_reg == watch_index)) begin
                watch_port_reg   <= dut.rec_sel_port_reg;
                watch_reset_reg  <= port_rst[dut.rec_sel_port_reg];
                watch_loaded_reg <= rec_load && (loaded_reg == watch_index);
            end else if (!watch_loaded_reg) begin
                watch_reset_reg  <= watch_reset_reg || port_rst[watch_port_reg];
                watch_loaded_reg <= rec_load && (loaded_reg == watch_index);
            end
        end
    end

    always @(*) begin
        if (started_reg) begin
            assume (watch_index == watch_index_reg);
        end
        if (checking) begin
            assert (dut.land_count_reg <= 2'd2);
            if (pop) begin
                assert (dut.land_count_reg != 2'd2);
            end
            assert (popped_reg - taken_reg == held);
            if (rec_taken && watch_popped_reg && (taken_reg == watch_index)) begin
                assert (m_item_rec == watch_data_reg);
                assert (m_item_stale == watch_reset_reg);
            end
        end
    end

endmodule
