// Atwater-PTP peer delay TX request word

`include "atw_defs.vh"

module atw_pdelay_txreq (
    input  wire [             3:0] msg_type,
    input  wire [             3:0] slot,
    input  wire [            15:0] seq,
    input  wire [            15:0] flags,
    input  wire [             7:0] log_interval,
    input  wire [`ATW_EPOCH_W-1:0] epoch,
    input  wire                    has_body,
    input  wire                    one_step,
    input  wire [   `ATW_TS_W-1:0] ref_ts,
    output reg  [`ATW_TXREQ_W-1:0] word
);

    // Pack the fields of a CMLDS request, its body goes to the body slot
    always @(*) begin
        word                    = {`ATW_TXREQ_W{1'b0}};
        word[`ATW_Q_HANDLE]     = {slot, 2'd0, msg_type, `ATW_ENG_PDELAY};
        word[`ATW_Q_TYPE]       = msg_type;
        word[`ATW_Q_MAJOR_SDO]  = `ATW_SDO_CMLDS;
        word[`ATW_Q_SEQ]        = seq;
        word[`ATW_Q_FLAGS]      = flags;
        word[`ATW_Q_LOG_INT]    = log_interval;
        word[`ATW_Q_PORT_EPOCH] = epoch;
        word[`ATW_Q_HAS_BODY]   = has_body;
        word[`ATW_Q_ONE_STEP]   = one_step;
        word[`ATW_Q_REF]        = ref_ts;
    end

endmodule
