// BMCA descriptor qualification

`include "atw_defs.vh"

module atw_bmca_qual #(
    parameter NUM_PORTS   = 4,
    parameter NUM_DOMAINS = 4
) (
    input wire                                clk,
    input wire                                rst_n,
    input wire [               NUM_PORTS-1:0] port_rst,
    input wire [  NUM_PORTS*`ATW_EPOCH_W-1:0] port_epoch,
    input wire [             NUM_DOMAINS-1:0] dom_rst,
    input wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0] dom_epoch,

    // Configuration
    input wire [  `ATW_CLKID_W-1:0] cfg_clock_id,
    input wire [   NUM_DOMAINS-1:0] cfg_auto,
    input wire [NUM_DOMAINS*32-1:0] cfg_ann_timeout,
    input wire [NUM_DOMAINS*16-1:0] cfg_steps_limit,
    input wire [NUM_DOMAINS*32-1:0] cfg_sig_timeout,

    // Announce and Signaling descriptors per port
    input  wire [                 NUM_PORTS-1:0] desc_valid,
    output wire [                 NUM_PORTS-1:0] desc_req,
    input  wire [                 NUM_PORTS-1:0] desc_grant,
    input  wire [                 NUM_PORTS-1:0] desc_word_valid,
    input  wire [NUM_PORTS*`ATW_DESC_WORD_W-1:0] desc_word_data,
    input  wire [                 NUM_PORTS-1:0] desc_word_last,
    input  wire [                 NUM_PORTS-1:0] desc_word_drop,

    // Roles in force and the vector store
    input  wire [NUM_DOMAINS*NUM_PORTS*`ATW_ROLE_W-1:0] role,
    input  wire [            NUM_DOMAINS*NUM_PORTS-1:0] port_enable,
    output reg                                          store_valid,
    output reg  [                                  7:0] store_entry,
    output reg  [                                208:0] store_vector,

    // Descriptor under evaluation and its verdict
    output reg                      eval_valid,
    output reg [   `ATW_PORT_W-1:0] eval_port,
    output reg [    `ATW_DOM_W-1:0] eval_dom,
    output reg [               7:0] eval_flags,
    output reg [`ATW_DA_BODY_W-1:0] eval_body,
    output reg                      eval_port_stale,
    output reg                      eval_dom_stale,
    output reg                      eval_is_announce,
    output reg                      eval_is_signaling,
    output reg                      eval_own,
    output reg                      eval_steps_bad,
    output reg                      eval_loop,
    output reg                      eval_record,
    output reg                      eval_gptp_cap,
    output reg                      eval_msg_int,
    output reg [              31:0] eval_timeout,
    output reg [              31:0] eval_sig_timeout
);

    localparam NP = NUM_PORTS;
    localparam ND = NUM_DOMAINS;
    localparam PW = `ATW_PORT_W;
    localparam DMW = `ATW_DOM_W;
    localparam EW = `ATW_EPOCH_W;
    localparam DW = `ATW_DA_W;
    localparam WW = `ATW_DESC_WORD_W;
    localparam WORD_W = $clog2(`ATW_DA_WORDS);
    localparam RW = `ATW_ROLE_W;
    localparam ARB_W = (NP > 1) ? $clog2(NP) : 1;
    localparam [2:0] ND_LIMIT = ND[2:0];
    localparam [7:0] NP_BYTE = NP[7:0];
    localparam [7:0] SUBTYPE_GPTP_CAP = 8'h04;
    localparam [7:0] SUBTYPE_MSG_INT = 8'h02;

    integer                     d;
    integer                     p;

    // Descriptor intake
    /* verilator lint_off UNUSEDSIGNAL */
    wire    [           NP-1:0] arb_grant;
    /* verilator lint_on UNUSEDSIGNAL */
    wire    [        ARB_W-1:0] arb_index;
    wire                        arb_valid;
    wire                        intake;

    // Descriptor fetch into the working register
    reg                         fetch_reg;
    reg                         granted_reg;
    reg     [        ARB_W-1:0] fetch_port_reg;
    reg     [       WORD_W-1:0] fetch_word_reg;
    reg     [        ARB_W-1:0] eval_port_reg;
    /* verilator lint_off UNUSEDSIGNAL */
    reg     [           DW-1:0] desc_reg;
    /* verilator lint_on UNUSEDSIGNAL */
    wire                        fetch_cancel;
    wire                        word_valid;
    wire                        word_last;
    wire                        word_drop;
    wire    [           WW-1:0] word_data;

    // Evaluation stage
    wire    [              3:0] eval_type_reg;
    wire    [`ATW_PORTID_W-1:0] eval_source_reg;
    wire    [           EW-1:0] eval_port_epoch_reg;
    wire    [           EW-1:0] eval_dom_epoch_reg;

    // Checks of the stage
    reg                         eval_dom_ok;
    reg                         eval_slave;
    reg                         eval_enabled;
    reg                         eval_live;
    reg     [             15:0] eval_steps_limit;
    reg     [           EW-1:0] eval_port_epoch_now;
    reg     [           EW-1:0] eval_dom_epoch_now;

    // Take one descriptor when the evaluation stage is free
    atw_rr_arb #(
        .N(NP)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (desc_valid),
        .advance    (intake),
        .grant      (arb_grant),
        .grant_index(arb_index),
        .grant_valid(arb_valid)
    );

    // Take the next descriptor in the cycle the last word of the current one arrives
    assign intake = arb_valid && (!fetch_reg || (word_valid && word_last));

    // Ask the picked port for its head descriptor until granted
    genvar g;
    generate
        for (g = 0; g < NP; g = g + 1) begin : g_req
            assign desc_req[g] = fetch_reg && !granted_reg && (fetch_port_reg == g);
        end
    endgenerate

    // A port reset can empty the class before the grant
    assign fetch_cancel        = fetch_reg && !granted_reg && !desc_valid[fetch_port_reg];
    assign word_valid          = fetch_reg && granted_reg && desc_word_valid[fetch_port_reg];
    assign word_last           = desc_word_last[fetch_port_reg];
    assign word_drop           = desc_word_drop[fetch_port_reg];
    assign word_data           = desc_word_data[fetch_port_reg*WW+:WW];

    // Fields of the descriptor under evaluation
    assign eval_type_reg       = desc_reg[`ATW_DA_TYPE];
    assign eval_source_reg     = desc_reg[`ATW_DA_SRC_ID];
    assign eval_port_epoch_reg = desc_reg[`ATW_DA_PORT_EPOCH];
    assign eval_dom_epoch_reg  = desc_reg[`ATW_DA_DOM_EPOCH];

    always @(*) begin
        eval_port  = {{(PW - ARB_W) {1'b0}}, eval_port_reg};
        eval_dom   = desc_reg[`ATW_DA_DOM];
        eval_flags = desc_reg[`ATW_DA_FLAGS];
        eval_body  = desc_reg[`ATW_DA_BODY];
    end

    // Look up the port and domain of the descriptor
    always @(*) begin
        eval_dom_ok         = ({1'b0, eval_dom} < ND_LIMIT);
        eval_port_epoch_now = port_epoch[0+:EW];
        eval_dom_epoch_now  = dom_epoch[0+:EW];
        eval_steps_limit    = cfg_steps_limit[0+:16];
        eval_timeout        = cfg_ann_timeout[0+:32];
        eval_sig_timeout    = cfg_sig_timeout[0+:32];
        eval_slave          = 1'b0;
        eval_enabled        = 1'b0;
        eval_dom_stale      = 1'b1;
        eval_port_stale     = 1'b1;
        for (p = 0; p < NP; p = p + 1) begin
            if (eval_port == p[PW-1:0]) begin
                eval_port_epoch_now = port_epoch[p*EW+:EW];
                eval_port_stale     = port_rst[p];
            end
        end
        for (d = 0; d < ND; d = d + 1) begin
            if (eval_dom == d[DMW-1:0]) begin
                eval_dom_epoch_now = dom_epoch[d*EW+:EW];
                eval_steps_limit   = cfg_steps_limit[d*16+:16];
                eval_timeout       = cfg_ann_timeout[d*32+:32];
                eval_sig_timeout   = cfg_sig_timeout[d*32+:32];
                eval_dom_stale     = dom_rst[d];
                for (p = 0; p < NP; p = p + 1) begin
                    if (eval_port == p[PW-1:0]) begin
                        eval_slave   = (role[(d*NP+p)*RW+:RW] == `ATW_ROLE_SLAVE);
                        eval_enabled = cfg_auto[d] && port_enable[d*NP+p];
                    end
                end
            end
        end
        eval_port_stale = eval_port_stale || (eval_port_epoch_reg != eval_port_epoch_now);
        eval_dom_stale  = eval_dom_stale || !eval_dom_ok || (eval_dom_epoch_reg != eval_dom_epoch_now);
    end

    // Qualify an Announce for the record and the store, and a Signaling TLV
    always @(*) begin
        eval_is_announce = (eval_type_reg == `ATW_MSG_ANNOUNCE);
        eval_is_signaling = (eval_type_reg == `ATW_MSG_SIGNALING);
        eval_own = (eval_source_reg[`ATW_PORTID_CLK] == cfg_clock_id);
        eval_steps_bad = (eval_body[`ATW_B_STEPS] >= eval_steps_limit);
        eval_loop = eval_body[`ATW_B_TR_OWN_ID];
        eval_live = eval_valid && !eval_port_stale && !eval_dom_stale && !eval_own;
        eval_record = eval_live && eval_is_announce && !eval_steps_bad && !eval_loop && eval_slave;
        store_valid = eval_live && eval_is_announce && !eval_steps_bad && !eval_loop && eval_enabled;
        store_entry = {6'd0, eval_dom} * NP_BYTE + {5'd0, eval_port};
        store_vector = {
            eval_flags[`ATW_FLAG_UNCERTAIN],
            eval_body[`ATW_B_PRIO1],
            eval_body[`ATW_B_QUALITY],
            eval_body[`ATW_B_PRIO2],
            eval_body[`ATW_B_GM_ID],
            eval_body[`ATW_B_STEPS],
            eval_source_reg
        };
        eval_gptp_cap = eval_live && eval_is_signaling &&
                        (eval_body[`ATW_B_SIG_SUBTYPE] == SUBTYPE_GPTP_CAP);
        eval_msg_int = eval_live && eval_is_signaling &&
                       (eval_body[`ATW_B_SIG_SUBTYPE] == SUBTYPE_MSG_INT);
    end

    // Fetch one descriptor over consecutive cycles, evaluate it in the cycle after its last word
    always @(posedge clk) begin
        if (!rst_n) begin
            eval_valid     <= 1'b0;
            fetch_reg      <= 1'b0;
            granted_reg    <= 1'b0;
            fetch_port_reg <= {ARB_W{1'b0}};
            fetch_word_reg <= {WORD_W{1'b0}};
            eval_port_reg  <= {ARB_W{1'b0}};
        end else begin
            eval_valid <= word_valid && word_last && !word_drop;
            if (word_valid && word_last) begin
                eval_port_reg <= fetch_port_reg;
            end
            if (fetch_cancel) begin
                fetch_reg <= 1'b0;
            end
            if (fetch_reg && desc_grant[fetch_port_reg]) begin
                granted_reg <= 1'b1;
            end
            if (word_valid) begin
                fetch_word_reg <= fetch_word_reg + 1'b1;
                if (word_last) begin
                    fetch_reg <= 1'b0;
                end
            end
            if (intake) begin
                fetch_reg      <= 1'b1;
                granted_reg    <= 1'b0;
                fetch_port_reg <= arb_index;
                fetch_word_reg <= {WORD_W{1'b0}};
            end
        end
    end

    // Datapath without reset
    always @(posedge clk) begin
        if (word_valid) begin
            desc_reg[fetch_word_reg*WW+:WW] <= word_data;
        end
    end

endmodule
