// Atwater-PTP shared definitions

`ifndef ATW_DEFS_VH
`define ATW_DEFS_VH

// Index widths
`define ATW_PORT_W          3
`define ATW_DOM_W           2
`define ATW_EPOCH_W         4
`define ATW_MAX_PORTS       8
`define ATW_MAX_DOMAINS     4
`define ATW_TRACE_SLOT_W    5

// Clock value {seconds, nanoseconds, fraction}
`define ATW_SEC_W           48
`define ATW_NS_W            30
`define ATW_FRAC_W          32
`define ATW_TIME_W          110
`define ATW_TIME_SEC        109:62
`define ATW_TIME_NS         61:32
`define ATW_TIME_FRAC       31:0
`define ATW_NS_PER_SEC      30'd1000000000

// Clock increment {nanoseconds[4:0], fraction[31:0]}
`define ATW_INC_W           37
`define ATW_INC_NOMINAL     37'h0C_8000_0000

// Timestamp {seconds, nanoseconds, fraction[15:0]}
`define ATW_TS_FRAC_W       16
`define ATW_TS_W            94
`define ATW_TS_SEC          93:46
`define ATW_TS_NS           45:16
`define ATW_TS_FRAC         15:0

// Wire timestamp {seconds[47:0], nanoseconds[31:0]}
`define ATW_WTS_W           80
`define ATW_WTS_SEC         79:32
`define ATW_WTS_NS          31:0

// Interval in 2^-16 ns, signed
`define ATW_IVL_W           64
`define ATW_OPND_W          48

// Rate offset, ratio = 1 + epsilon * 2^-41
`define ATW_RATE_W          32
`define ATW_RATE_SHIFT      41

// PHY phase, one step is 12.5 ns / 16 = 0.78125 ns = 51200 * 2^-16 ns
`define ATW_PHASE_W         4
`define ATW_PHASE_STEP      64'd51200

// Identities
`define ATW_CLKID_W         64
`define ATW_PORTID_W        80
`define ATW_PORTID_CLK      79:16
`define ATW_PORTID_NUM      15:0

// Stream beat
`define ATW_BEAT_W          16

// Port speed encoding of port_speed
`define ATW_SPEED_100M      1'b0
`define ATW_SPEED_1G        1'b1

// Message types
`define ATW_MSG_SYNC        4'h0
`define ATW_MSG_DELAY_REQ   4'h1
`define ATW_MSG_PDELAY_REQ  4'h2
`define ATW_MSG_PDELAY_RESP 4'h3
`define ATW_MSG_FOLLOW_UP   4'h8
`define ATW_MSG_DELAY_RESP  4'h9
`define ATW_MSG_PDELAY_RFU  4'hA
`define ATW_MSG_ANNOUNCE    4'hB
`define ATW_MSG_SIGNALING   4'hC
`define ATW_MSG_MANAGEMENT  4'hD

// Header constants
`define ATW_ETHERTYPE_PTP   16'h88F7
`define ATW_ETHERTYPE_VLAN  16'h8100
`define ATW_ETHERTYPE_QINQ  16'h88A8
`define ATW_ETHERTYPE_IPV4  16'h0800
`define ATW_ETHERTYPE_IPV6  16'h86DD
`define ATW_UDP_EVENT       16'd319
`define ATW_UDP_GENERAL     16'd320
`define ATW_PTP_DA          48'h0180_C200_000E
`define ATW_VERSION_PTP     4'd2
`define ATW_MINOR_VERSION   4'd1
`define ATW_SDO_GPTP        4'h1
`define ATW_SDO_CMLDS       4'h2
`define ATW_FLAG_TWO_STEP   9
`define ATW_FLAG_UNCERTAIN  6
`define ATW_TLV_ORG_EXT     16'h0003
`define ATW_TLV_PATH_TRACE  16'h0008
`define ATW_ORG_ID_8021     24'h0080C2
`define ATW_ORG_SUB_FU_INFO 24'h000001
`define ATW_ORG_SUB_MSG_INT 24'h000002
`define ATW_ORG_SUB_GPTP_CAP 24'h000004

// Message interval request TLV flags
`define ATW_MIR_COMPUTE_NRR 0
`define ATW_MIR_COMPUTE_MLD 1
`define ATW_MIR_ONE_STEP_RX 2

// Message lengths in bytes (PTP message only)
`define ATW_LEN_HEADER      16'd34
`define ATW_LEN_SYNC_2STEP  16'd44
`define ATW_LEN_SYNC_1STEP  16'd76
`define ATW_LEN_FOLLOW_UP   16'd76
`define ATW_LEN_PDELAY      16'd54
`define ATW_LEN_ANNOUNCE    16'd64
`define ATW_LEN_SIGNALING   16'd60

// Descriptor classes
`define ATW_NUM_CLASSES     3
`define ATW_CLASS_PDELAY    0
`define ATW_CLASS_SYNC      1
`define ATW_CLASS_ANNOUNCE  2
`define ATW_CLASS_FIFO_DEPTH 4

// Descriptor memory of a port, slot s holds words {s, 0} to {s, WORDS - 1}
`define ATW_DESC_WORD_W     64
`define ATW_DESC_SLOTS      16
`define ATW_DESC_SLOT_W     4
`define ATW_DESC_STRIDE_W   4
`define ATW_DESC_MAX_W      640
`define ATW_DESC_MAX_WORDS  10

// Pdelay class descriptor, Pdelay_Req, Pdelay_Resp, Pdelay_Resp_Follow_Up
`define ATW_DP_W            448
`define ATW_DP_WORDS        7
`define ATW_DP_TYPE         3:0
`define ATW_DP_PORT_EPOCH   7:4
`define ATW_DP_FLAGS        23:8
`define ATW_DP_SEQ          39:24
`define ATW_DP_CORR         103:40
`define ATW_DP_SRC_ID       183:104
`define ATW_DP_TS_LOCAL     277:184
`define ATW_DP_TS           357:278
`define ATW_DP_REQ_ID       437:358

// Sync class descriptor, Sync and Follow_Up
`define ATW_DS_W            640
`define ATW_DS_WORDS        10
`define ATW_DS_TYPE         3:0
`define ATW_DS_DOM          5:4
`define ATW_DS_PORT_EPOCH   9:6
`define ATW_DS_DOM_EPOCH    13:10
`define ATW_DS_STEP_EPOCH   17:14
`define ATW_DS_FLAGS        33:18
`define ATW_DS_SEQ          49:34
`define ATW_DS_CORR         113:50
`define ATW_DS_SRC_ID       193:114
`define ATW_DS_TS_LOCAL     287:194
`define ATW_DS_TS_DOM       381:288
`define ATW_DS_ORIGIN       461:382
`define ATW_DS_CSRO         493:462
`define ATW_DS_GM_TBI       509:494
`define ATW_DS_GM_PHASE     605:510
`define ATW_DS_GM_FREQ      637:606

// Announce class descriptor, Announce and Signaling, BODY is ATW_B_* [169:0]
`define ATW_DA_W            320
`define ATW_DA_WORDS        5
`define ATW_DA_BODY_W       170
`define ATW_DA_TYPE         3:0
`define ATW_DA_DOM          5:4
`define ATW_DA_PORT_EPOCH   9:6
`define ATW_DA_DOM_EPOCH    13:10
`define ATW_DA_FLAGS        21:14
`define ATW_DA_SRC_ID       101:22
`define ATW_DA_BODY         271:102

// Engines named in a handle
`define ATW_ENG_W           2
`define ATW_ENG_PDELAY      2'd0
`define ATW_ENG_SYNC        2'd1
`define ATW_ENG_BMCA        2'd2
`define ATW_NUM_ENGINES     3

// Request handle {slot, domain, messageType, engine}
`define ATW_HANDLE_W        12
`define ATW_H_ENG           1:0
`define ATW_H_TYPE          5:2
`define ATW_H_DOM           7:6
`define ATW_H_SLOT          11:8

// Message body union, 256 bits
`define ATW_BODY_W          256
// Sync, Follow_Up
`define ATW_B_ORIGIN        79:0
`define ATW_B_CSRO          111:80
`define ATW_B_GM_TBI        127:112
`define ATW_B_GM_PHASE      223:128
`define ATW_B_GM_FREQ       255:224
// Pdelay_Resp, Pdelay_Resp_Follow_Up
`define ATW_B_PD_TS         79:0
`define ATW_B_PD_REQ_ID     159:80
// Announce
`define ATW_B_UTC_OFFSET    15:0
`define ATW_B_PRIO1         23:16
`define ATW_B_QUALITY       55:24
`define ATW_B_PRIO2         63:56
`define ATW_B_GM_ID         127:64
`define ATW_B_STEPS         143:128
`define ATW_B_TIME_SOURCE   151:144
`define ATW_B_TR_SLOT       156:152
`define ATW_B_TR_LEN        163:157
`define ATW_B_TR_OVERFLOW   164
`define ATW_B_TR_OWN_ID     165
`define ATW_B_TR_PORT       168:166
`define ATW_B_TR_VALID      169
// Signaling
`define ATW_B_TARGET_ID     79:0
`define ATW_B_SIG_SUBTYPE   87:80
`define ATW_B_SIG_INT0      95:88
`define ATW_B_SIG_INT1      103:96
`define ATW_B_SIG_INT2      111:104
`define ATW_B_SIG_FLAGS     119:112

// TX request from an engine to a port, the body waits in the port's TX body memory
`define ATW_TXREQ_W         236
`define ATW_Q_HANDLE        11:0
`define ATW_Q_TYPE          15:12
`define ATW_Q_DOM           17:16
`define ATW_Q_DOMAIN_NUM    25:18
`define ATW_Q_MAJOR_SDO     29:26
`define ATW_Q_MINOR_SDO     37:30
`define ATW_Q_SEQ           53:38
`define ATW_Q_FLAGS         69:54
`define ATW_Q_LOG_INT       77:70
`define ATW_Q_PORT_EPOCH    81:78
`define ATW_Q_STEP_EPOCH    85:82
`define ATW_Q_DOM_EPOCH     89:86
`define ATW_Q_ONE_STEP      90
// One-step edit: originTimestamp from the domain clock at departure
`define ATW_Q_ORIGIN_NOW    91
// The correctionField and body are in a body slot; clear means both are zero
`define ATW_Q_HAS_BODY      92
// Announce pathTrace to relay, as ATW_B_TR_*
`define ATW_Q_TR_LEN        99:93
`define ATW_Q_TR_SLOT       104:100
`define ATW_Q_TR_PORT       107:105
`define ATW_Q_TR_VALID      108
`define ATW_Q_TR_OVERFLOW   109
// One-step edit: correctionField += (departure - REF) x (1 + RATE x 2^-41)
`define ATW_Q_REF           203:110
`define ATW_Q_RATE          235:204

// TX body memory of a port: 8 slots of 8 words, a slot holds the message image
// from correctionField on, 16-bit message words in wire order, 4 to a word
`define ATW_TXB_SLOTS       8
`define ATW_TXB_SLOT_W      3
`define ATW_TXB_WORDS       8
`define ATW_TXB_INDEX_W     3
`define ATW_TXB_DATA_W      64
`define ATW_TXB_CORR_WORDS  4
// First message word of the body, after the 34-byte header
`define ATW_TXB_BODY_WORD   17

// Body write from an engine to a port {last, line, index, data}
`define ATW_BWR_W           71
`define ATW_W_DATA          63:0
`define ATW_W_INDEX         66:64
`define ATW_W_LINE          69:67
`define ATW_W_LAST          70

// TX request lines per port, in priority order
`define ATW_NUM_TXQ         7
`define ATW_TXQ_PD_RESP     0
`define ATW_TXQ_SYNC        1
`define ATW_TXQ_FOLLOW_UP   2
`define ATW_TXQ_PD_RFU      3
`define ATW_TXQ_PD_REQ      4
`define ATW_TXQ_ANNOUNCE    5
`define ATW_TXQ_SIGNALING   6

// Egress record of a two-step message
`define ATW_REC_W           224
`define ATW_R_HANDLE        11:0
`define ATW_R_SEQ           27:12
`define ATW_R_TS_LOCAL      121:28
`define ATW_R_TS_DOM        215:122
`define ATW_R_PORT_EPOCH    219:216
`define ATW_R_DOM_EPOCH     223:220

// Offset sample from sync to servo
`define ATW_SMP_W           120
`define ATW_S_OFFSET        109:0
`define ATW_S_STEP_EPOCH    113:110
`define ATW_S_DOM           115:114
`define ATW_S_DOM_EPOCH     119:116

// Clock command from servo to clock unit
`define ATW_CLKOP_W         2
`define ATW_CLKOP_FREQ      2'd0
`define ATW_CLKOP_STEP      2'd1
`define ATW_CLKOP_LOAD      2'd2

// Arithmetic engine
`define ATW_MUL_A_W         48
`define ATW_MUL_B_W         32
`define ATW_MUL_P_W         80
// The editor keeps the rate product without its low 11 bits. Its running sum
// moves in steps of 25 x 2^11 (one PHY phase step), so they never carry.
`define ATW_EDIT_LOW_W      11
`define ATW_EDIT_PROD_W     (`ATW_MUL_P_W - `ATW_EDIT_LOW_W)
`define ATW_MUL_LATENCY     4
`define ATW_DIV_N_W         80
`define ATW_DIV_D_W         48
`define ATW_DIV_Q_W         48
`define ATW_ARITH_TAG_W     8
`define ATW_MUL_PDELAY      0
`define ATW_MUL_SYNC        1
`define ATW_MUL_SERVO       2
`define ATW_MUL_EDIT0       3
`define ATW_DIV_PDELAY      0
`define ATW_DIV_IO          1
`define ATW_NUM_DIV         2

// Port roles
`define ATW_ROLE_W          2
`define ATW_ROLE_DISABLED   2'd0
`define ATW_ROLE_MASTER     2'd1
`define ATW_ROLE_SLAVE      2'd2
`define ATW_ROLE_PASSIVE    2'd3

// Servo states
`define ATW_SERVO_W         2
`define ATW_SERVO_FREE      2'd0
`define ATW_SERVO_ACQUIRE   2'd1
`define ATW_SERVO_LOCKED    2'd2
`define ATW_SERVO_HOLDOVER  2'd3

// Interrupt sources
`define ATW_IRQ_W           14
`define ATW_IRQ_SERVO_STATE 0
`define ATW_IRQ_LOSS_SYNC   1
`define ATW_IRQ_AS_CAPABLE  2
`define ATW_IRQ_ROLE        3
`define ATW_IRQ_MON_FAULT   4
`define ATW_IRQ_SW_TS       5
`define ATW_IRQ_EVENT_IN    6
`define ATW_IRQ_MULTI_RESP  7
`define ATW_IRQ_TS_DROP     8
`define ATW_IRQ_CLASS_DROP  9
`define ATW_IRQ_ANN_TIMEOUT 10
`define ATW_IRQ_STEP        11
`define ATW_IRQ_UNUSABLE    12
`define ATW_IRQ_UNCERTAIN   13

// Register map, byte addresses
`define ATW_REG_ADDR_W      16
`define ATW_REG_DATA_W      32
`define ATW_WIN_MASK        16'hFC00
`define ATW_WIN_GLOBAL      16'h0000
`define ATW_WIN_CLK         16'h0400
`define ATW_WIN_SERVO       16'h0800
`define ATW_WIN_SYNC        16'h0C00
`define ATW_WIN_BMCA        16'h1000
`define ATW_WIN_PDELAY      16'h1400
`define ATW_WIN_MON         16'h1800
`define ATW_WIN_IO          16'h1C00
`define ATW_WIN_PORT0       16'h2000
`define ATW_WIN_PORT_STRIDE 16'h0400
`define ATW_PWIN_MASK       16'h0300
`define ATW_PWIN_RX         16'h0000
`define ATW_PWIN_TSU        16'h0100
`define ATW_PWIN_TX         16'h0200
`define ATW_PWIN_EDIT       16'h0300

// Global registers
`define ATW_R_ID            16'h0000
`define ATW_R_PARAMS        16'h0004
`define ATW_R_SCRATCH       16'h0008
`define ATW_R_IRQ_STATUS    16'h0010
`define ATW_R_IRQ_ENABLE    16'h0014
`define ATW_R_CLOCK_ID_LO   16'h0020
`define ATW_R_CLOCK_ID_HI   16'h0024
`define ATW_R_PORT_RESET    16'h0030
`define ATW_R_DOM_RESET     16'h0034
`define ATW_R_DOM_CFG0      16'h0040
`define ATW_R_EPOCHS        16'h0050
`define ATW_ID_VALUE        32'h4154_5750

// Latency of the internal register bus, request to response
`define ATW_REG_LATENCY     1

`endif
