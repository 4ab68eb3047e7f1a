// Engine front end checker

module atw_eng_front_chk #(
    parameter NUM_PORTS   = 4,
    parameter NUM_CLASSES = 3
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [NUM_PORTS-1:0]   s_desc_valid,
    input logic [NUM_PORTS-1:0]   s_desc_req,
    input logic [NUM_PORTS-1:0]   s_desc_grant,
    input logic                   fetch_reg,
    input logic                   granted_reg,
    input logic [NUM_PORTS-1:0]   s_rec_valid,
    input logic [NUM_PORTS-1:0]   s_rec_ready,
    input logic [1:0]             land_count_reg,
    input logic [NUM_CLASSES-1:0] class_req,
    input logic                   take,
    input logic [NUM_CLASSES-1:0] class_grant,
    input logic                   m_item_valid,
    input logic                   m_item_ready,
    input logic [NUM_CLASSES-1:0] m_item_kind
);

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // Pops only of valid items, one per cycle
    assert property ((s_desc_grant & ~s_desc_valid) == '0)
        else $error("atw_eng_front: descriptor granted while not valid");
    assert property ($onehot0(s_desc_req))
        else $error("atw_eng_front: descriptor requested from more than one port");
    assert property ((s_desc_grant & ~s_desc_req) == '0)
        else $error("atw_eng_front: descriptor granted without a request");
    assert property (fetch_reg && !granted_reg && (s_desc_grant != '0) |=> fetch_reg && granted_reg)
        else $error("atw_eng_front: grant lost");
    assert property (m_item_valid |-> !fetch_reg)
        else $error("atw_eng_front: item valid during a descriptor fetch");
    assert property ($onehot0(s_rec_ready))
        else $error("atw_eng_front: record pop offered to more than one port");

    // The landing buffer takes every popped record
    assert property (land_count_reg <= 2'd2)
        else $error("atw_eng_front: landing buffer count out of range");
    assert property (((s_rec_valid & s_rec_ready) != '0) |-> (land_count_reg != 2'd2))
        else $error("atw_eng_front: record popped into a full landing buffer");
    assert property (take |-> $onehot(class_grant))
        else $error("atw_eng_front: take without exactly one class granted");

    // The item holds until taken
    assert property ((m_item_valid && !m_item_ready)
                     |=> m_item_valid && $stable(m_item_kind))
        else $error("atw_eng_front: item changed before ready");
    assert property (m_item_valid |-> $onehot(m_item_kind))
        else $error("atw_eng_front: item kind is not one-hot");

    // A waiting class is taken before any other class is taken twice
    logic [7:0] passed [NUM_CLASSES];

    always_ff @(posedge clk) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
            if (!rst_n || !class_req[c] || (take && class_grant[c])) begin
                passed[c] <= '0;
            end else if (take && (passed[c] != 8'hFF)) begin
                passed[c] <= passed[c] + 8'd1;
            end
        end
    end

    genvar c;
    generate
        for (c = 0; c < NUM_CLASSES; c = c + 1) begin : g_class
            assert property (passed[c] <= NUM_CLASSES - 1)
                else $error("atw_eng_front: class %0d passed over more than %0d times", c,
                            NUM_CLASSES - 1);
        end
    endgenerate

    // A waiting port is popped before any other port of its class is popped twice
    logic [7:0] rec_passed  [NUM_PORTS];
    logic [7:0] desc_passed [NUM_PORTS];

    always_ff @(posedge clk) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
            if (!rst_n || !s_rec_valid[p] || s_rec_ready[p]) begin
                rec_passed[p] <= '0;
            end else if (((s_rec_valid & s_rec_ready) != '0) && (rec_passed[p] != 8'hFF)) begin
                rec_passed[p] <= rec_passed[p] + 8'd1;
            end
            if (!rst_n || !s_desc_valid[p] || s_desc_grant[p]) begin
                desc_passed[p] <= '0;
            end else if ((s_desc_grant != '0) && (desc_passed[p] != 8'hFF)) begin
                desc_passed[p] <= desc_passed[p] + 8'd1;
            end
        end
    end

    genvar p;
    generate
        for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
            assert property (rec_passed[p] <= NUM_PORTS - 1)
                else $error("atw_eng_front: record of port %0d passed over", p);
            assert property (desc_passed[p] <= NUM_PORTS - 1)
                else $error("atw_eng_front: descriptor of port %0d passed over", p);
        end
    endgenerate

endmodule

bind atw_eng_front atw_eng_front_chk #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_CLASSES(NUM_CLASSES)
) u_atw_eng_front_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_desc_valid(s_desc_valid),
    .s_desc_req  (s_desc_req),
    .s_desc_grant(s_desc_grant),
    .fetch_reg   (fetch_reg),
    .granted_reg (granted_reg),
    .s_rec_valid (s_rec_valid),
    .s_rec_ready (s_rec_ready),
    .land_count_reg(land_count_reg),
    .class_req   (class_req),
    .take        (take),
    .class_grant (class_grant),
    .m_item_valid(m_item_valid),
    .m_item_ready(m_item_ready),
    .m_item_kind (m_item_kind)
);
