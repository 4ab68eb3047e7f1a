// Timestamping unit miter for mutant row 26

`include "atw_defs.vh"

module equiv_row_26 #(
    parameter NUM_DOMAINS = 1,
    parameter FIFO_DEPTH = 2
) (
    input wire clk,
    input wire rst_n,
    input wire [`ATW_PORT_W-1:0] port_index,
    input wire port_rst,
    input wire [`ATW_EPOCH_W-1:0] port_epoch,
    input wire reg_valid,
    input wire reg_write,
    input wire [`ATW_REG_ADDR_W-1:0] reg_addr,
    input wire [`ATW_REG_DATA_W-1:0] reg_wdata,
    input wire port_speed,
    input wire [`ATW_TIME_W-1:0] local_time,
    input wire [NUM_DOMAINS*`ATW_TIME_W-1:0] dom_time,
    input wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0] dom_step_epoch,
    input wire rx_sof,
    input wire [`ATW_PHASE_W-1:0] rx_phase,
    input wire rx_meta_valid,
    input wire [3:0] rx_meta_type,
    input wire [`ATW_DOM_W-1:0] rx_meta_dom,
    input wire tx_sof,
    input wire [`ATW_HANDLE_W-1:0] tx_handle,
    input wire [15:0] tx_seq,
    input wire [`ATW_DOM_W-1:0] tx_dom,
    input wire [`ATW_EPOCH_W-1:0] tx_dom_epoch,
    input wire tx_rec_req,
    input wire tx_sw_req,
    input wire [15:0] tx_sw_tag,
    input wire tx_phase_valid,
    input wire tx_eof,
    input wire tx_err,
    input wire [`ATW_PHASE_W-1:0] tx_phase,
    input wire [`ATW_NUM_ENGINES-1:0] rec_ready
);

    // Outputs of both copies
    wire [`ATW_REG_DATA_W-1:0] gold_reg_rdata;
    wire [`ATW_REG_DATA_W-1:0] gate_reg_rdata;
    wire gold_reg_hit;
    wire gate_reg_hit;
    wire gold_rx_ts_valid;
    wire gate_rx_ts_valid;
    wire [`ATW_TS_W-1:0] gold_rx_ts_local;
    wire [`ATW_TS_W-1:0] gate_rx_ts_local;
    wire [`ATW_TS_W-1:0] gold_rx_ts_dom;
    wire [`ATW_TS_W-1:0] gate_rx_ts_dom;
    wire [`ATW_EPOCH_W-1:0] gold_rx_ts_step_epoch;
    wire [`ATW_EPOCH_W-1:0] gate_rx_ts_step_epoch;
    wire [`ATW_TS_W-1:0] gold_rx_sof_ts;
    wire [`ATW_TS_W-1:0] gate_rx_sof_ts;
    wire gold_tx_ts_valid;
    wire gate_tx_ts_valid;
    wire [`ATW_TS_W-1:0] gold_tx_ts_local;
    wire [`ATW_TS_W-1:0] gate_tx_ts_local;
    wire [`ATW_TS_W-1:0] gold_tx_ts_dom;
    wire [`ATW_TS_W-1:0] gate_tx_ts_dom;
    wire [`ATW_NUM_ENGINES-1:0] gold_rec_valid;
    wire [`ATW_NUM_ENGINES-1:0] gate_rec_valid;
    wire [`ATW_REC_W-1:0] gold_rec_data;
    wire [`ATW_REC_W-1:0] gate_rec_data;
    wire [`ATW_IRQ_W-1:0] gold_irq_event;
    wire [`ATW_IRQ_W-1:0] gate_irq_event;

    atw_tsu #(
        .NUM_DOMAINS(NUM_DOMAINS),
        .FIFO_DEPTH(FIFO_DEPTH)
    ) gold (
        .clk(clk),
        .rst_n(rst_n),
        .port_index(port_index),
        .port_rst(port_rst),
        .port_epoch(port_epoch),
        .reg_valid(reg_valid),
        .reg_write(reg_write),
        .reg_addr(reg_addr),
        .reg_wdata(reg_wdata),
        .port_speed(port_speed),
        .local_time(local_time),
        .dom_time(dom_time),
        .dom_step_epoch(dom_step_epoch),
        .rx_sof(rx_sof),
        .rx_phase(rx_phase),
        .rx_meta_valid(rx_meta_valid),
        .rx_meta_type(rx_meta_type),
        .rx_meta_dom(rx_meta_dom),
        .tx_sof(tx_sof),
        .tx_handle(tx_handle),
        .tx_seq(tx_seq),
        .tx_dom(tx_dom),
        .tx_dom_epoch(tx_dom_epoch),
        .tx_rec_req(tx_rec_req),
        .tx_sw_req(tx_sw_req),
        .tx_sw_tag(tx_sw_tag),
        .tx_phase_valid(tx_phase_valid),
        .tx_eof(tx_eof),
        .tx_err(tx_err),
        .tx_phase(tx_phase),
        .rec_ready(rec_ready),
        .reg_rdata(gold_reg_rdata),
        .reg_hit(gold_reg_hit),
        .rx_ts_valid(gold_rx_ts_valid),
        .rx_ts_local(gold_rx_ts_local),
        .rx_ts_dom(gold_rx_ts_dom),
        .rx_ts_step_epoch(gold_rx_ts_step_epoch),
        .rx_sof_ts(gold_rx_sof_ts),
        .tx_ts_valid(gold_tx_ts_valid),
        .tx_ts_local(gold_tx_ts_local),
        .tx_ts_dom(gold_tx_ts_dom),
        .rec_valid(gold_rec_valid),
        .rec_data(gold_rec_data),
        .irq_event(gold_irq_event)
    );

    atw_tsu_mutant #(
        .NUM_DOMAINS(NUM_DOMAINS),
        .FIFO_DEPTH(FIFO_DEPTH)
    ) gate (
        .clk(clk),
        .rst_n(rst_n),
        .port_index(port_index),
        .port_rst(port_rst),
        .port_epoch(port_epoch),
        .reg_valid(reg_valid),
        .reg_write(reg_write),
        .reg_addr(reg_addr),
        .reg_wdata(reg_wdata),
        .port_speed(port_speed),
        .local_time(local_time),
        .dom_time(dom_time),
        .dom_step_epoch(dom_step_epoch),
        .rx_sof(rx_sof),
        .rx_phase(rx_phase),
        .rx_meta_valid(rx_meta_valid),
        .rx_meta_type(rx_meta_type),
        .rx_meta_dom(rx_meta_dom),
        .tx_sof(tx_sof),
        .tx_handle(tx_handle),
        .tx_seq(tx_seq),
        .tx_dom(tx_dom),
        .tx_dom_epoch(tx_dom_epoch),
        .tx_rec_req(tx_rec_req),
        .tx_sw_req(tx_sw_req),
        .tx_sw_tag(tx_sw_tag),
        .tx_phase_valid(tx_phase_valid),
        .tx_eof(tx_eof),
        .tx_err(tx_err),
        .tx_phase(tx_phase),
        .rec_ready(rec_ready),
        .reg_rdata(gate_reg_rdata),
        .reg_hit(gate_reg_hit),
        .rx_ts_valid(gate_rx_ts_valid),
        .rx_ts_local(gate_rx_ts_local),
        .rx_ts_dom(gate_rx_ts_dom),
        .rx_ts_step_epoch(gate_rx_ts_step_epoch),
        .rx_sof_ts(gate_rx_sof_ts),
        .tx_ts_valid(gate_tx_ts_valid),
        .tx_ts_local(gate_tx_ts_local),
        .tx_ts_dom(gate_tx_ts_dom),
        .rec_valid(gate_rec_valid),
        .rec_data(gate_rec_data),
        .irq_event(gate_irq_event)
    );

    // Start both copies in the same state, in reset
    reg start = 1'b1;
    always @(posedge clk) begin
        start <= 1'b0;
    end
    always @(*) begin
        if (start) begin
            assume (!rst_n);
        end
    end

    // Registers that the fault reaches
    // unequal: handle_reg
`include "state_equal.svh"

    // Note a tx_sof since the last reset, which loads handle_reg in both copies
    reg loaded;
    always @(posedge clk) begin
        if (!rst_n) begin
            loaded <= 1'b0;
        end else if (tx_sof) begin
            loaded <= 1'b1;
        end
    end

    // No frame is in flight before it, and the handles are equal after it
    always @(*) begin
        if (!start) begin
            assert (loaded || (!gold.u_tx.open_reg && !gold.u_tx.dom_req_reg && !gold.u_tx.local_req_reg
                               && gold.u_tx.dom_wait_reg == 2'd0 && gold.u_tx.local_wait_reg == 2'd0));
            assert (!loaded || (gold.handle_reg == gate.handle_reg));
        end
    end

    // Every output alike
    always @(*) begin
        if (!start) begin
            assert (gold_reg_rdata == gate_reg_rdata);
            assert (gold_reg_hit == gate_reg_hit);
            assert (gold_rx_ts_valid == gate_rx_ts_valid);
            assert (gold_rx_ts_local == gate_rx_ts_local);
            assert (gold_rx_ts_dom == gate_rx_ts_dom);
            assert (gold_rx_ts_step_epoch == gate_rx_ts_step_epoch);
            assert (gold_rx_sof_ts == gate_rx_sof_ts);
            assert (gold_tx_ts_valid == gate_tx_ts_valid);
            assert (gold_tx_ts_local == gate_tx_ts_local);
            assert (gold_tx_ts_dom == gate_tx_ts_dom);
            assert (gold_rec_valid == gate_rec_valid);
            assert (gold_rec_data == gate_rec_data);
            assert (gold_irq_event == gate_irq_event);
        end
    end

endmodule
