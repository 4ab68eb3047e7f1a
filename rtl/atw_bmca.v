// BMCA engine

`include "atw_defs.vh"

module atw_bmca #(
    parameter NUM_PORTS   = 4,
    parameter NUM_DOMAINS = 4
) (
    input wire                                clk,
    input wire                                rst_n,
    input wire [               NUM_PORTS-1:0] port_rst,
    input wire [  NUM_PORTS*`ATW_EPOCH_W-1:0] port_epoch,
    input wire [             NUM_DOMAINS-1:0] dom_rst,
    input wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0] dom_epoch,

    // Register bus
    input  wire                       reg_valid,
    input  wire                       reg_write,
    input  wire [`ATW_REG_ADDR_W-1:0] reg_addr,
    input  wire [`ATW_REG_DATA_W-1:0] reg_wdata,
    output wire [`ATW_REG_DATA_W-1:0] reg_rdata,
    output wire                       reg_hit,

    // Global configuration
    input wire [ `ATW_CLKID_W-1:0] cfg_clock_id,
    input wire [NUM_DOMAINS*8-1:0] cfg_dom_number,
    input wire [NUM_DOMAINS*4-1:0] cfg_dom_major_sdo,
    input wire [NUM_DOMAINS*8-1:0] cfg_dom_minor_sdo,

    // Announce and Signaling descriptors per port
    input  wire [                 NUM_PORTS-1:0] desc_valid,
    output wire [                 NUM_PORTS-1:0] desc_req,
    input  wire [                 NUM_PORTS-1:0] desc_grant,
    input  wire [                 NUM_PORTS-1:0] desc_word_valid,
    input  wire [NUM_PORTS*`ATW_DESC_WORD_W-1:0] desc_word_data,
    input  wire [                 NUM_PORTS-1:0] desc_word_last,
    input  wire [                 NUM_PORTS-1:0] desc_word_drop,

    // TX requests per port
    output wire [             NUM_PORTS-1:0] ann_valid,
    output wire [NUM_PORTS*`ATW_TXREQ_W-1:0] ann_data,
    input  wire [             NUM_PORTS-1:0] ann_ready,
    output wire [             NUM_PORTS-1:0] sig_valid,
    output wire [NUM_PORTS*`ATW_TXREQ_W-1:0] sig_data,
    input  wire [             NUM_PORTS-1:0] sig_ready,
    output wire                              body_valid,
    output wire [           `ATW_PORT_W-1:0] body_port,
    output wire [            `ATW_BWR_W-1:0] body_data,
    input  wire                              body_ready,

    // PathTrace commit and release
    output wire                         tr_valid,
    output wire [      `ATW_PORT_W-1:0] tr_port,
    output wire [`ATW_TRACE_SLOT_W-1:0] tr_slot,
    output wire [       `ATW_DOM_W-1:0] tr_dom,
    output wire                         tr_commit,

    // Protocol state
    input  wire [                        NUM_PORTS-1:0] as_capable,
    input  wire [                      NUM_DOMAINS-1:0] sync_loss,
    input  wire [                      NUM_DOMAINS-1:0] servo_unusable,
    input  wire [                        NUM_PORTS-1:0] one_step_rx_cfg,
    output wire [            NUM_DOMAINS*NUM_PORTS-1:0] nbr_one_step_rx,
    output reg  [                      NUM_DOMAINS-1:0] sync_uncertain,
    output reg  [NUM_DOMAINS*NUM_PORTS*`ATW_ROLE_W-1:0] role,
    output reg  [                      NUM_DOMAINS-1:0] is_gm,
    output wire [                       `ATW_IRQ_W-1:0] irq_event
);

    localparam NP = NUM_PORTS;
    localparam ND = NUM_DOMAINS;
    localparam NE = ND * NP;
    localparam PW = `ATW_PORT_W;
    localparam RW = `ATW_ROLE_W;

    // Take the port resets and epochs through a register, so that no path of the unit starts at them
    reg [             NUM_PORTS-1:0] port_rst_reg;
    reg [NUM_PORTS*`ATW_EPOCH_W-1:0] port_epoch_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            port_rst_reg   <= {NUM_PORTS{1'b1}};
            port_epoch_reg <= {NUM_PORTS * `ATW_EPOCH_W{1'b0}};
        end else begin
            port_rst_reg   <= port_rst;
            port_epoch_reg <= port_epoch;
        end
    end

    integer                            d;
    integer                            p;

    // Configuration from the register block
    wire    [                  ND-1:0] cfg_gm;
    wire    [                  ND-1:0] cfg_sig_enable;
    wire    [                  ND-1:0] cfg_auto;
    wire    [                  ND-1:0] cfg_sig_required;
    wire    [                ND*8-1:0] cfg_priority1;
    wire    [                ND*8-1:0] cfg_priority2;
    wire    [               ND*32-1:0] cfg_quality;
    wire    [             ND*NP*2-1:0] cfg_port_role;
    wire    [               ND*32-1:0] cfg_ann_interval;
    wire    [                ND*8-1:0] cfg_ann_log_interval;
    wire    [               ND*32-1:0] cfg_ann_timeout;
    wire    [               ND*16-1:0] cfg_steps_limit;
    wire    [               ND*32-1:0] cfg_time_source;
    wire    [               ND*32-1:0] cfg_sig_interval;
    wire    [                ND*8-1:0] cfg_sig_log_interval;
    wire    [               ND*32-1:0] cfg_sig_timeout;
    reg     [               ND*32-1:0] gm_info;
    reg     [               ND*32-1:0] gm_time_info;
    reg     [               ND*32-1:0] nbr_status;
    wire    [                ND*8-1:0] rx_count_inc;
    wire    [                ND*8-1:0] tx_count_inc;

    // Data-set comparison
    reg     [              ND*112-1:0] own_system;
    reg     [                  NE-1:0] port_enable;
    wire    [               NE*RW-1:0] auto_role;
    wire    [                  ND-1:0] auto_gm;
    wire    [                  NE-1:0] stored;
    wire    [                  NE-1:0] demote;
    wire                               store_valid;
    wire    [                     7:0] store_entry;
    wire    [                   208:0] store_vector;
    wire                               clear_valid;
    wire    [                     7:0] clear_entry;

    // Recorded grandmaster information
    wire    [                  ND-1:0] gm_valid;
    wire    [               ND*PW-1:0] gm_port;
    wire    [                ND*8-1:0] gm_priority1;
    wire    [                ND*8-1:0] gm_priority2;
    wire    [               ND*32-1:0] gm_quality;
    wire    [               ND*64-1:0] gm_id;
    wire    [               ND*16-1:0] gm_steps;
    wire    [                ND*8-1:0] gm_time_source;
    wire    [               ND*16-1:0] gm_utc_offset;
    wire    [                ND*8-1:0] gm_flags;
    wire    [                  ND-1:0] trace_held;
    wire    [               ND*PW-1:0] trace_port;
    wire    [ND*`ATW_TRACE_SLOT_W-1:0] trace_slot;
    wire    [                ND*7-1:0] trace_len;
    wire    [                  ND-1:0] trace_none;
    wire    [                  NE-1:0] nbr_gptp;
    wire                               ann_timeout_event;

    // Roles, time base and events
    reg     [                    31:0] now_reg;
    reg     [               NE*RW-1:0] role_next;
    reg     [                  ND-1:0] is_gm_next;
    reg     [                  ND-1:0] sync_uncertain_next;
    reg     [                  ND-1:0] slave_seen;
    reg                                role_irq_reg;

    atw_bmca_regs #(
        .NUM_PORTS  (NUM_PORTS),
        .NUM_DOMAINS(NUM_DOMAINS)
    ) u_regs (
        .clk                 (clk),
        .rst_n               (rst_n),
        .reg_valid           (reg_valid),
        .reg_write           (reg_write),
        .reg_addr            (reg_addr),
        .reg_wdata           (reg_wdata),
        .reg_rdata           (reg_rdata),
        .reg_hit             (reg_hit),
        .cfg_gm              (cfg_gm),
        .cfg_sig_enable      (cfg_sig_enable),
        .cfg_auto            (cfg_auto),
        .cfg_sig_required    (cfg_sig_required),
        .cfg_priority1       (cfg_priority1),
        .cfg_priority2       (cfg_priority2),
        .cfg_quality         (cfg_quality),
        .cfg_port_role       (cfg_port_role),
        .cfg_ann_interval    (cfg_ann_interval),
        .cfg_ann_log_interval(cfg_ann_log_interval),
        .cfg_ann_timeout     (cfg_ann_timeout),
        .cfg_steps_limit     (cfg_steps_limit),
        .cfg_time_source     (cfg_time_source),
        .cfg_sig_interval    (cfg_sig_interval),
        .cfg_sig_log_interval(cfg_sig_log_interval),
        .cfg_sig_timeout     (cfg_sig_timeout),
        .role                (role),
        .gm_info             (gm_info),
        .gm_quality          (gm_quality),
        .gm_id               (gm_id),
        .gm_steps            (gm_steps),
        .gm_time_source      (gm_time_info),
        .nbr_status          (nbr_status),
        .count_inc           (rx_count_inc | tx_count_inc)
    );

    // Pack status words
    always @(*) begin
        nbr_status = {ND * 32{1'b0}};
        for (d = 0; d < ND; d = d + 1) begin
            gm_info[d*32+:32] = {
                8'd0,
                gm_priority2[d*8+:8],
                gm_priority1[d*8+:8],
                1'b0,
                sync_uncertain[d],
                servo_unusable[d],
                sync_loss[d],
                gm_port[d*PW+:PW],
                gm_valid[d]
            };
            gm_time_info[d*32+:32] = {
                gm_flags[d*8+:8], gm_time_source[d*8+:8], gm_utc_offset[d*16+:16]
            };
            for (p = 0; p < NP; p = p + 1) begin
                nbr_status[d*32+p]    = nbr_gptp[d*NP+p];
                nbr_status[d*32+8+p]  = nbr_one_step_rx[d*NP+p];
                nbr_status[d*32+16+p] = demote[d*NP+p];
            end
        end
    end

    // Resolve roles, a port without asCapable or in reset is disabled
    always @(*) begin
        slave_seen = {ND{1'b0}};
        for (d = 0; d < ND; d = d + 1) begin
            is_gm_next[d] = (cfg_auto[d] ? auto_gm[d] : cfg_gm[d]) && !dom_rst[d];
            sync_uncertain_next[d] = gm_valid[d] && !is_gm[d] && gm_flags[d*8+`ATW_FLAG_UNCERTAIN];
            own_system[d*112+:112] = {
                cfg_priority1[d*8+:8], cfg_quality[d*32+:32], cfg_priority2[d*8+:8], cfg_clock_id
            };
            for (p = 0; p < NP; p = p + 1) begin
                port_enable[d*NP+p] = !port_rst_reg[p] && as_capable[p] && !dom_rst[d] &&
                                      (cfg_port_role[(d*NP+p)*RW+:RW] != `ATW_ROLE_DISABLED) &&
                                      (!cfg_sig_required[d] || nbr_gptp[d*NP+p]);
                if (!port_enable[d*NP+p]) begin
                    role_next[(d*NP+p)*RW+:RW] = `ATW_ROLE_DISABLED;
                end else if (cfg_auto[d]) begin
                    role_next[(d*NP+p)*RW+:RW] = auto_role[(d*NP+p)*RW+:RW];
                end else if (cfg_port_role[(d*NP+p)*RW+:RW] == `ATW_ROLE_SLAVE) begin
                    // Only the lowest configured slave port of a domain is slave
                    role_next[(d*NP+p)*RW+:RW] = slave_seen[d] ? `ATW_ROLE_PASSIVE : `ATW_ROLE_SLAVE;
                    slave_seen[d] = 1'b1;
                end else begin
                    role_next[(d*NP+p)*RW+:RW] = cfg_port_role[(d*NP+p)*RW+:RW];
                end
            end
        end
    end

    // Rank received vectors when the domain chooses its own roles
    atw_bmca_cmp #(
        .NUM_PORTS  (NUM_PORTS),
        .NUM_DOMAINS(NUM_DOMAINS)
    ) u_cmp (
        .clk            (clk),
        .rst_n          (rst_n),
        .port_rst       (port_rst_reg),
        .dom_rst        (dom_rst),
        .cfg_clock_id   (cfg_clock_id),
        .own_system     (own_system),
        .cfg_auto       (cfg_auto),
        .port_enable    (port_enable),
        .role           (role),
        .cfg_ann_timeout(cfg_ann_timeout),
        .sync_loss      (sync_loss),
        .servo_unusable (servo_unusable),
        .store_valid    (store_valid),
        .store_entry    (store_entry),
        .store_vector   (store_vector),
        .clear_valid    (clear_valid),
        .clear_entry    (clear_entry),
        .auto_role      (auto_role),
        .auto_gm        (auto_gm),
        .stored         (stored),
        .demote         (demote)
    );

    atw_bmca_rx #(
        .NUM_PORTS  (NUM_PORTS),
        .NUM_DOMAINS(NUM_DOMAINS)
    ) u_rx (
        .clk              (clk),
        .rst_n            (rst_n),
        .port_rst         (port_rst_reg),
        .port_epoch       (port_epoch_reg),
        .dom_rst          (dom_rst),
        .dom_epoch        (dom_epoch),
        .now              (now_reg),
        .cfg_clock_id     (cfg_clock_id),
        .cfg_auto         (cfg_auto),
        .cfg_ann_timeout  (cfg_ann_timeout),
        .cfg_steps_limit  (cfg_steps_limit),
        .cfg_sig_timeout  (cfg_sig_timeout),
        .desc_valid       (desc_valid),
        .desc_req         (desc_req),
        .desc_grant       (desc_grant),
        .desc_word_valid  (desc_word_valid),
        .desc_word_data   (desc_word_data),
        .desc_word_last   (desc_word_last),
        .desc_word_drop   (desc_word_drop),
        .role             (role),
        .port_enable      (port_enable),
        .stored           (stored),
        .store_valid      (store_valid),
        .store_entry      (store_entry),
        .store_vector     (store_vector),
        .clear_valid      (clear_valid),
        .clear_entry      (clear_entry),
        .sync_loss        (sync_loss),
        .tr_valid         (tr_valid),
        .tr_port          (tr_port),
        .tr_slot          (tr_slot),
        .tr_dom           (tr_dom),
        .tr_commit        (tr_commit),
        .gm_valid         (gm_valid),
        .gm_port          (gm_port),
        .gm_priority1     (gm_priority1),
        .gm_priority2     (gm_priority2),
        .gm_quality       (gm_quality),
        .gm_id            (gm_id),
        .gm_steps         (gm_steps),
        .gm_time_source   (gm_time_source),
        .gm_utc_offset    (gm_utc_offset),
        .gm_flags         (gm_flags),
        .trace_held       (trace_held),
        .trace_port       (trace_port),
        .trace_slot       (trace_slot),
        .trace_len        (trace_len),
        .trace_none       (trace_none),
        .nbr_gptp         (nbr_gptp),
        .nbr_one_step     (nbr_one_step_rx),
        .count_inc        (rx_count_inc),
        .ann_timeout_event(ann_timeout_event)
    );

    atw_bmca_tx #(
        .NUM_PORTS  (NUM_PORTS),
        .NUM_DOMAINS(NUM_DOMAINS)
    ) u_tx (
        .clk                 (clk),
        .rst_n               (rst_n),
        .port_rst            (port_rst_reg),
        .port_epoch          (port_epoch_reg),
        .dom_rst             (dom_rst),
        .dom_epoch           (dom_epoch),
        .now                 (now_reg),
        .cfg_clock_id        (cfg_clock_id),
        .cfg_dom_number      (cfg_dom_number),
        .cfg_dom_major_sdo   (cfg_dom_major_sdo),
        .cfg_dom_minor_sdo   (cfg_dom_minor_sdo),
        .cfg_sig_enable      (cfg_sig_enable),
        .cfg_priority1       (cfg_priority1),
        .cfg_priority2       (cfg_priority2),
        .cfg_quality         (cfg_quality),
        .cfg_ann_interval    (cfg_ann_interval),
        .cfg_ann_log_interval(cfg_ann_log_interval),
        .cfg_time_source     (cfg_time_source),
        .cfg_sig_interval    (cfg_sig_interval),
        .cfg_sig_log_interval(cfg_sig_log_interval),
        .one_step_rx_cfg     (one_step_rx_cfg),
        .role                (role),
        .is_gm               (is_gm),
        .gm_valid            (gm_valid),
        .gm_priority1        (gm_priority1),
        .gm_priority2        (gm_priority2),
        .gm_quality          (gm_quality),
        .gm_id               (gm_id),
        .gm_steps            (gm_steps),
        .gm_time_source      (gm_time_source),
        .gm_utc_offset       (gm_utc_offset),
        .gm_flags            (gm_flags),
        .trace_held          (trace_held),
        .trace_port          (trace_port),
        .trace_slot          (trace_slot),
        .trace_len           (trace_len),
        .trace_none          (trace_none),
        .ann_valid           (ann_valid),
        .ann_data            (ann_data),
        .ann_ready           (ann_ready),
        .sig_valid           (sig_valid),
        .sig_data            (sig_data),
        .sig_ready           (sig_ready),
        .body_valid          (body_valid),
        .body_port           (body_port),
        .body_data           (body_data),
        .body_ready          (body_ready),
        .count_inc           (tx_count_inc)
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            now_reg        <= 32'd0;
            role           <= {NE * RW{1'b0}};
            is_gm          <= {ND{1'b0}};
            sync_uncertain <= {ND{1'b0}};
            role_irq_reg   <= 1'b0;
        end else begin
            now_reg        <= now_reg + 32'd1;
            role           <= role_next;
            is_gm          <= is_gm_next;
            sync_uncertain <= sync_uncertain_next;
            role_irq_reg   <= (role_next != role);
        end
    end

    assign irq_event = ({{(`ATW_IRQ_W - 1) {1'b0}}, role_irq_reg} << `ATW_IRQ_ROLE) |
                       ({{(`ATW_IRQ_W - 1) {1'b0}}, ann_timeout_event} << `ATW_IRQ_ANN_TIMEOUT);

endmodule
