/* Atwater-PTP register map */

#ifndef ATW_PTP_REGS_H
#define ATW_PTP_REGS_H

/* Block bases */
#define ATW_GLOBAL_BASE                          0x0000u
#define ATW_CLK_BASE                             0x0400u
#define ATW_SERVO_BASE                           0x0800u
#define ATW_SYNC_BASE                            0x0C00u
#define ATW_BMCA_BASE                            0x1000u
#define ATW_PDELAY_BASE                          0x1400u
#define ATW_MON_BASE                             0x1800u
#define ATW_IO_BASE                              0x1C00u
#define ATW_PORT_BASE(p)                         (0x2000u + 0x400u * (p))
#define ATW_PORT_RX                              0x000u
#define ATW_PORT_TSU                             0x100u
#define ATW_PORT_TX                              0x200u
#define ATW_PORT_EDIT                            0x300u

/* Interrupt sources, bits of IRQ_STATUS and IRQ_ENABLE */
#define ATW_IRQ_SERVO_STATE                      (1u << 0)
#define ATW_IRQ_LOSS_SYNC                        (1u << 1)
#define ATW_IRQ_AS_CAPABLE                       (1u << 2)
#define ATW_IRQ_ROLE                             (1u << 3)
#define ATW_IRQ_MON_FAULT                        (1u << 4)
#define ATW_IRQ_SW_TS                            (1u << 5)
#define ATW_IRQ_EVENT_IN                         (1u << 6)
#define ATW_IRQ_MULTI_RESP                       (1u << 7)
#define ATW_IRQ_TS_DROP                          (1u << 8)
#define ATW_IRQ_CLASS_DROP                       (1u << 9)
#define ATW_IRQ_ANN_TIMEOUT                      (1u << 10)
#define ATW_IRQ_STEP                             (1u << 11)
#define ATW_IRQ_PTSF_UNUSABLE                    (1u << 12)
#define ATW_IRQ_PTSF_SYNC_UNCERTAIN              (1u << 13)

/* Global registers */
#define ATW_ID                                   0x0000u                 /* RO */
#define ATW_PARAMS                               0x0004u                 /* RO */
#define ATW_PARAMS_NUM_PORTS_SHIFT               0
#define ATW_PARAMS_NUM_PORTS_MASK                0x0000000Fu
#define ATW_PARAMS_NUM_DOMAINS_SHIFT             4
#define ATW_PARAMS_NUM_DOMAINS_MASK              0x000000F0u
#define ATW_PARAMS_FIFO_DEPTH_SHIFT              8
#define ATW_PARAMS_FIFO_DEPTH_MASK               0x0000FF00u
#define ATW_SCRATCH                              0x0008u                 /* RW */
#define ATW_IRQ_STATUS                           0x0010u                 /* W1C */
#define ATW_IRQ_ENABLE                           0x0014u                 /* RW */
#define ATW_CLOCK_ID_LO                          0x0020u                 /* RW */
#define ATW_CLOCK_ID_HI                          0x0024u                 /* RW */
#define ATW_PORT_RESET                           0x0030u                 /* RW */
#define ATW_DOM_RESET                            0x0034u                 /* RW */
#define ATW_DOM_CFG(d)                           (ATW_GLOBAL_BASE + 0x4u * (d) + 0x040u) /* RW */
#define ATW_DOM_CFG_ENABLE_SHIFT                 0
#define ATW_DOM_CFG_ENABLE_MASK                  0x00000001u
#define ATW_DOM_CFG_DOMAIN_NUMBER_SHIFT          8
#define ATW_DOM_CFG_DOMAIN_NUMBER_MASK           0x0000FF00u
#define ATW_DOM_CFG_MAJOR_SDO_ID_SHIFT           16
#define ATW_DOM_CFG_MAJOR_SDO_ID_MASK            0x000F0000u
#define ATW_DOM_CFG_MINOR_SDO_ID_SHIFT           20
#define ATW_DOM_CFG_MINOR_SDO_ID_MASK            0x0FF00000u
#define ATW_EPOCHS                               0x0050u                 /* RO */
#define ATW_DOM_EPOCHS                           0x0054u                 /* RO */

/* Clock registers */
#define ATW_CLK_SNAPSHOT                         (ATW_CLK_BASE + 0x000u) /* WO */
#define ATW_CLK_LOCAL_FRAC                       (ATW_CLK_BASE + 0x010u) /* RO */
#define ATW_CLK_LOCAL_NS                         (ATW_CLK_BASE + 0x014u) /* RO */
#define ATW_CLK_LOCAL_SEC_LO                     (ATW_CLK_BASE + 0x018u) /* RO */
#define ATW_CLK_LOCAL_SEC_HI                     (ATW_CLK_BASE + 0x01Cu) /* RO */
#define ATW_CLK_LOCAL_INC_NS                     (ATW_CLK_BASE + 0x020u) /* RW */
#define ATW_CLK_LOCAL_INC_NS_SHIFT               0
#define ATW_CLK_LOCAL_INC_NS_MASK                0x0000001Fu
#define ATW_CLK_LOCAL_INC_FRAC                   (ATW_CLK_BASE + 0x024u) /* RW */
#define ATW_CLK_TIME_FRAC(d)                     (ATW_CLK_BASE + 0x100u + 0x40u * (d) + 0x000u) /* RO */
#define ATW_CLK_TIME_NS(d)                       (ATW_CLK_BASE + 0x100u + 0x40u * (d) + 0x004u) /* RO */
#define ATW_CLK_TIME_SEC_LO(d)                   (ATW_CLK_BASE + 0x100u + 0x40u * (d) + 0x008u) /* RO */
#define ATW_CLK_TIME_SEC_HI(d)                   (ATW_CLK_BASE + 0x100u + 0x40u * (d) + 0x00Cu) /* RO */
#define ATW_CLK_INC_NS(d)                        (ATW_CLK_BASE + 0x100u + 0x40u * (d) + 0x010u) /* RW */
#define ATW_CLK_INC_NS_SHIFT                     0
#define ATW_CLK_INC_NS_MASK                      0x0000001Fu
#define ATW_CLK_INC_FRAC(d)                      (ATW_CLK_BASE + 0x100u + 0x40u * (d) + 0x014u) /* RW */
#define ATW_CLK_ADJ(d)                           (ATW_CLK_BASE + 0x100u + 0x40u * (d) + 0x018u) /* RO */
#define ATW_CLK_STEP_DROPPED(d)                  (ATW_CLK_BASE + 0x100u + 0x40u * (d) + 0x01Cu) /* RC */
#define ATW_CLK_SET_FRAC(d)                      (ATW_CLK_BASE + 0x100u + 0x40u * (d) + 0x020u) /* RW */
#define ATW_CLK_SET_NS(d)                        (ATW_CLK_BASE + 0x100u + 0x40u * (d) + 0x024u) /* RW */
#define ATW_CLK_SET_NS_SHIFT                     0
#define ATW_CLK_SET_NS_MASK                      0x3FFFFFFFu
#define ATW_CLK_SET_SEC_LO(d)                    (ATW_CLK_BASE + 0x100u + 0x40u * (d) + 0x028u) /* RW */
#define ATW_CLK_SET_SEC_HI(d)                    (ATW_CLK_BASE + 0x100u + 0x40u * (d) + 0x02Cu) /* RW */
#define ATW_CLK_CMD(d)                           (ATW_CLK_BASE + 0x100u + 0x40u * (d) + 0x030u) /* WO */
#define ATW_CLK_SLEW_RATE(d)                     (ATW_CLK_BASE + 0x100u + 0x40u * (d) + 0x034u) /* RW */
#define ATW_CLK_SLEW_AMOUNT(d)                   (ATW_CLK_BASE + 0x100u + 0x40u * (d) + 0x038u) /* RW */
#define ATW_CLK_STEP_STATUS(d)                   (ATW_CLK_BASE + 0x100u + 0x40u * (d) + 0x03Cu) /* RO */
#define ATW_CLK_STEP_STATUS_STEP_EPOCH_SHIFT     0
#define ATW_CLK_STEP_STATUS_STEP_EPOCH_MASK      0x0000000Fu
#define ATW_CLK_STEP_STATUS_STEPS_SHIFT          16
#define ATW_CLK_STEP_STATUS_STEPS_MASK           0xFFFF0000u

/* Servo registers */
#define ATW_SERVO_CFG(d)                         (ATW_SERVO_BASE + 0x40u * (d) + 0x000u) /* RW */
#define ATW_SERVO_CFG_ENABLE_SHIFT               0
#define ATW_SERVO_CFG_ENABLE_MASK                0x00000001u
#define ATW_SERVO_CFG_WINDOW_SHIFT               8
#define ATW_SERVO_CFG_WINDOW_MASK                0x00000700u
#define ATW_SERVO_KP(d)                          (ATW_SERVO_BASE + 0x40u * (d) + 0x004u) /* RW */
#define ATW_SERVO_KP_SHIFT                       0
#define ATW_SERVO_KP_MASK                        0x7FFFFFFFu
#define ATW_SERVO_KI(d)                          (ATW_SERVO_BASE + 0x40u * (d) + 0x008u) /* RW */
#define ATW_SERVO_KI_SHIFT                       0
#define ATW_SERVO_KI_MASK                        0x7FFFFFFFu
#define ATW_SERVO_STEP_THRESHOLD(d)              (ATW_SERVO_BASE + 0x40u * (d) + 0x00Cu) /* RW */
#define ATW_SERVO_FREQ_CLAMP(d)                  (ATW_SERVO_BASE + 0x40u * (d) + 0x010u) /* RW */
#define ATW_SERVO_FREQ_CLAMP_SHIFT               0
#define ATW_SERVO_FREQ_CLAMP_MASK                0x7FFFFFFFu
#define ATW_SERVO_LOCK_THRESHOLD(d)              (ATW_SERVO_BASE + 0x40u * (d) + 0x014u) /* RW */
#define ATW_SERVO_OUTLIER_GATE(d)                (ATW_SERVO_BASE + 0x40u * (d) + 0x018u) /* RW */
#define ATW_SERVO_LIMITS(d)                      (ATW_SERVO_BASE + 0x40u * (d) + 0x01Cu) /* RW */
#define ATW_SERVO_LIMITS_LOCK_COUNT_SHIFT        0
#define ATW_SERVO_LIMITS_LOCK_COUNT_MASK         0x0000FFFFu
#define ATW_SERVO_LIMITS_REJECT_LIMIT_SHIFT      16
#define ATW_SERVO_LIMITS_REJECT_LIMIT_MASK       0xFFFF0000u
#define ATW_SERVO_STATUS(d)                      (ATW_SERVO_BASE + 0x40u * (d) + 0x020u) /* RO */
#define ATW_SERVO_STATUS_STATE_SHIFT             0
#define ATW_SERVO_STATUS_STATE_MASK              0x00000003u
#define ATW_SERVO_STATUS_PTSF_LOSS_SYNC_SHIFT    4
#define ATW_SERVO_STATUS_PTSF_LOSS_SYNC_MASK     0x00000010u
#define ATW_SERVO_STATUS_PTSF_UNUSABLE_SHIFT     5
#define ATW_SERVO_STATUS_PTSF_UNUSABLE_MASK      0x00000020u
#define ATW_SERVO_STATUS_PTSF_SYNC_UNCERTAIN_SHIFT 6
#define ATW_SERVO_STATUS_PTSF_SYNC_UNCERTAIN_MASK 0x00000040u
#define ATW_SERVO_FREQ_ADJ(d)                    (ATW_SERVO_BASE + 0x40u * (d) + 0x024u) /* RO */
#define ATW_SERVO_LAST_OFFSET_LO(d)              (ATW_SERVO_BASE + 0x40u * (d) + 0x028u) /* RO */
#define ATW_SERVO_LAST_OFFSET_HI(d)              (ATW_SERVO_BASE + 0x40u * (d) + 0x02Cu) /* RO */
#define ATW_SERVO_SAMPLES(d)                     (ATW_SERVO_BASE + 0x40u * (d) + 0x030u) /* RC */
#define ATW_SERVO_STALE_DROP(d)                  (ATW_SERVO_BASE + 0x40u * (d) + 0x034u) /* RC */
#define ATW_SERVO_REJECTED(d)                    (ATW_SERVO_BASE + 0x40u * (d) + 0x038u) /* RC */
#define ATW_SERVO_STEPS(d)                       (ATW_SERVO_BASE + 0x40u * (d) + 0x03Cu) /* RC */
#define ATW_SERVO_P_HOLD                         (ATW_SERVO_BASE + 0x100u) /* RW */
#define ATW_SERVO_P_HOLD_SHIFT                   0
#define ATW_SERVO_P_HOLD_MASK                    0x00FFFFFFu

/* Sync registers */
#define ATW_SYNC_CFG(d)                          (ATW_SYNC_BASE + 0x80u * (d) + 0x000u) /* RW */
#define ATW_SYNC_CFG_RELAY_ENABLE_SHIFT          0
#define ATW_SYNC_CFG_RELAY_ENABLE_MASK           0x00000001u
#define ATW_SYNC_CFG_SAMPLE_ENABLE_SHIFT         1
#define ATW_SYNC_CFG_SAMPLE_ENABLE_MASK          0x00000002u
#define ATW_SYNC_INTERVAL(d)                     (ATW_SYNC_BASE + 0x80u * (d) + 0x004u) /* RW */
#define ATW_SYNC_LOG_INTERVAL(d)                 (ATW_SYNC_BASE + 0x80u * (d) + 0x008u) /* RW */
#define ATW_SYNC_LOG_INTERVAL_SHIFT              0
#define ATW_SYNC_LOG_INTERVAL_MASK               0x000000FFu
#define ATW_SYNC_SYNC_RECEIPT_TIMEOUT(d)         (ATW_SYNC_BASE + 0x80u * (d) + 0x00Cu) /* RW */
#define ATW_SYNC_RX_SYNC(d)                      (ATW_SYNC_BASE + 0x80u * (d) + 0x010u) /* RC */
#define ATW_SYNC_RX_FU(d)                        (ATW_SYNC_BASE + 0x80u * (d) + 0x014u) /* RC */
#define ATW_SYNC_DISCARD_STALE(d)                (ATW_SYNC_BASE + 0x80u * (d) + 0x018u) /* RC */
#define ATW_SYNC_FU_NO_MATCH(d)                  (ATW_SYNC_BASE + 0x80u * (d) + 0x01Cu) /* RC */
#define ATW_SYNC_RECEIPT_TIMEOUT(d)              (ATW_SYNC_BASE + 0x80u * (d) + 0x020u) /* RC */
#define ATW_SYNC_TX_SYNC(d)                      (ATW_SYNC_BASE + 0x80u * (d) + 0x024u) /* RC */
#define ATW_SYNC_TX_FU(d)                        (ATW_SYNC_BASE + 0x80u * (d) + 0x028u) /* RC */
#define ATW_SYNC_REC_MISMATCH(d)                 (ATW_SYNC_BASE + 0x80u * (d) + 0x02Cu) /* RC */
#define ATW_SYNC_SAMPLES(d)                      (ATW_SYNC_BASE + 0x80u * (d) + 0x030u) /* RC */
#define ATW_SYNC_FU_TIMEOUT(d)                   (ATW_SYNC_BASE + 0x80u * (d) + 0x034u) /* RC */
#define ATW_SYNC_RATE_RATIO(d)                   (ATW_SYNC_BASE + 0x80u * (d) + 0x040u) /* RO */
#define ATW_SYNC_SLAVE_PORT(d)                   (ATW_SYNC_BASE + 0x80u * (d) + 0x044u) /* RO */
#define ATW_SYNC_SLAVE_PORT_SLAVE_PORT_SHIFT     0
#define ATW_SYNC_SLAVE_PORT_SLAVE_PORT_MASK      0x00000007u
#define ATW_SYNC_SLAVE_PORT_SLAVE_PORT_PRESENT_SHIFT 8
#define ATW_SYNC_SLAVE_PORT_SLAVE_PORT_PRESENT_MASK 0x00000100u
#define ATW_SYNC_SLAVE_PORT_PTSF_LOSS_SYNC_SHIFT 9
#define ATW_SYNC_SLAVE_PORT_PTSF_LOSS_SYNC_MASK  0x00000200u
#define ATW_SYNC_SLAVE_PORT_GRANDMASTER_SHIFT    10
#define ATW_SYNC_SLAVE_PORT_GRANDMASTER_MASK     0x00000400u
#define ATW_SYNC_LAST_SEQ(d)                     (ATW_SYNC_BASE + 0x80u * (d) + 0x048u) /* RO */
#define ATW_SYNC_LAST_SEQ_LAST_ACCEPTED_SEQUENCE_ID_SHIFT 0
#define ATW_SYNC_LAST_SEQ_LAST_ACCEPTED_SEQUENCE_ID_MASK 0x0000FFFFu
#define ATW_SYNC_LAST_SEQ_VALID_SHIFT            16
#define ATW_SYNC_LAST_SEQ_VALID_MASK             0x00010000u

/* BMCA registers */
#define ATW_BMCA_CFG(d)                          (ATW_BMCA_BASE + 0x80u * (d) + 0x000u) /* RW */
#define ATW_BMCA_CFG_GM_SHIFT                    0
#define ATW_BMCA_CFG_GM_MASK                     0x00000001u
#define ATW_BMCA_CFG_SIG_ENABLE_SHIFT            1
#define ATW_BMCA_CFG_SIG_ENABLE_MASK             0x00000002u
#define ATW_BMCA_CFG_AUTO_SHIFT                  2
#define ATW_BMCA_CFG_AUTO_MASK                   0x00000004u
#define ATW_BMCA_CFG_SIG_REQUIRED_SHIFT          3
#define ATW_BMCA_CFG_SIG_REQUIRED_MASK           0x00000008u
#define ATW_BMCA_PRIORITY(d)                     (ATW_BMCA_BASE + 0x80u * (d) + 0x004u) /* RW */
#define ATW_BMCA_PRIORITY_PRIORITY1_SHIFT        0
#define ATW_BMCA_PRIORITY_PRIORITY1_MASK         0x000000FFu
#define ATW_BMCA_PRIORITY_PRIORITY2_SHIFT        8
#define ATW_BMCA_PRIORITY_PRIORITY2_MASK         0x0000FF00u
#define ATW_BMCA_CLOCK_QUALITY(d)                (ATW_BMCA_BASE + 0x80u * (d) + 0x008u) /* RW */
#define ATW_BMCA_CLOCK_QUALITY_CLOCK_CLASS_SHIFT 24
#define ATW_BMCA_CLOCK_QUALITY_CLOCK_CLASS_MASK  0xFF000000u
#define ATW_BMCA_CLOCK_QUALITY_CLOCK_ACCURACY_SHIFT 16
#define ATW_BMCA_CLOCK_QUALITY_CLOCK_ACCURACY_MASK 0x00FF0000u
#define ATW_BMCA_CLOCK_QUALITY_OFFSET_SCALED_LOG_VARIANCE_SHIFT 0
#define ATW_BMCA_CLOCK_QUALITY_OFFSET_SCALED_LOG_VARIANCE_MASK 0x0000FFFFu
#define ATW_BMCA_PORT_ROLE(d)                    (ATW_BMCA_BASE + 0x80u * (d) + 0x00Cu) /* RW */
#define ATW_BMCA_ANN_INTERVAL(d)                 (ATW_BMCA_BASE + 0x80u * (d) + 0x010u) /* RW */
#define ATW_BMCA_ANN_LOG_INTERVAL(d)             (ATW_BMCA_BASE + 0x80u * (d) + 0x014u) /* RW */
#define ATW_BMCA_ANN_LOG_INTERVAL_SHIFT          0
#define ATW_BMCA_ANN_LOG_INTERVAL_MASK           0x000000FFu
#define ATW_BMCA_ANN_RECEIPT_TIMEOUT(d)          (ATW_BMCA_BASE + 0x80u * (d) + 0x018u) /* RW */
#define ATW_BMCA_STEPS_REMOVED_LIMIT(d)          (ATW_BMCA_BASE + 0x80u * (d) + 0x01Cu) /* RW */
#define ATW_BMCA_STEPS_REMOVED_LIMIT_SHIFT       0
#define ATW_BMCA_STEPS_REMOVED_LIMIT_MASK        0x0000FFFFu
#define ATW_BMCA_TIME_SOURCE(d)                  (ATW_BMCA_BASE + 0x80u * (d) + 0x020u) /* RW */
#define ATW_BMCA_TIME_SOURCE_CURRENT_UTC_OFFSET_SHIFT 0
#define ATW_BMCA_TIME_SOURCE_CURRENT_UTC_OFFSET_MASK 0x0000FFFFu
#define ATW_BMCA_TIME_SOURCE_TIME_SOURCE_SHIFT   16
#define ATW_BMCA_TIME_SOURCE_TIME_SOURCE_MASK    0x00FF0000u
#define ATW_BMCA_TIME_SOURCE_FLAGS_OCTET_SHIFT   24
#define ATW_BMCA_TIME_SOURCE_FLAGS_OCTET_MASK    0xFF000000u
#define ATW_BMCA_SIG_INTERVAL(d)                 (ATW_BMCA_BASE + 0x80u * (d) + 0x024u) /* RW */
#define ATW_BMCA_SIG_LOG_INTERVAL(d)             (ATW_BMCA_BASE + 0x80u * (d) + 0x028u) /* RW */
#define ATW_BMCA_SIG_LOG_INTERVAL_SHIFT          0
#define ATW_BMCA_SIG_LOG_INTERVAL_MASK           0x000000FFu
#define ATW_BMCA_ROLE_STATUS(d)                  (ATW_BMCA_BASE + 0x80u * (d) + 0x02Cu) /* RO */
#define ATW_BMCA_GM_INFO(d)                      (ATW_BMCA_BASE + 0x80u * (d) + 0x030u) /* RO */
#define ATW_BMCA_GM_INFO_VALID_SHIFT             0
#define ATW_BMCA_GM_INFO_VALID_MASK              0x00000001u
#define ATW_BMCA_GM_INFO_RX_PORT_SHIFT 1
#define ATW_BMCA_GM_INFO_RX_PORT_MASK 0x0000000Eu
#define ATW_BMCA_GM_INFO_PTSF_LOSS_SYNC_SHIFT    4
#define ATW_BMCA_GM_INFO_PTSF_LOSS_SYNC_MASK     0x00000010u
#define ATW_BMCA_GM_INFO_PTSF_UNUSABLE_SHIFT     5
#define ATW_BMCA_GM_INFO_PTSF_UNUSABLE_MASK      0x00000020u
#define ATW_BMCA_GM_INFO_PTSF_SYNC_UNCERTAIN_SHIFT 6
#define ATW_BMCA_GM_INFO_PTSF_SYNC_UNCERTAIN_MASK 0x00000040u
#define ATW_BMCA_GM_INFO_PRIORITY1_SHIFT         8
#define ATW_BMCA_GM_INFO_PRIORITY1_MASK          0x0000FF00u
#define ATW_BMCA_GM_INFO_PRIORITY2_SHIFT         16
#define ATW_BMCA_GM_INFO_PRIORITY2_MASK          0x00FF0000u
#define ATW_BMCA_GM_QUALITY(d)                   (ATW_BMCA_BASE + 0x80u * (d) + 0x034u) /* RO */
#define ATW_BMCA_GM_ID_LO(d)                     (ATW_BMCA_BASE + 0x80u * (d) + 0x038u) /* RO */
#define ATW_BMCA_GM_ID_HI(d)                     (ATW_BMCA_BASE + 0x80u * (d) + 0x03Cu) /* RO */
#define ATW_BMCA_GM_STEPS_REMOVED(d)             (ATW_BMCA_BASE + 0x80u * (d) + 0x040u) /* RO */
#define ATW_BMCA_GM_STEPS_REMOVED_SHIFT          0
#define ATW_BMCA_GM_STEPS_REMOVED_MASK           0x0000FFFFu
#define ATW_BMCA_GM_TIME_SOURCE(d)               (ATW_BMCA_BASE + 0x80u * (d) + 0x044u) /* RO */
#define ATW_BMCA_NBR_STATUS(d)                   (ATW_BMCA_BASE + 0x80u * (d) + 0x048u) /* RO */
#define ATW_BMCA_NBR_STATUS_GPTP_CAPABLE_SHIFT   0
#define ATW_BMCA_NBR_STATUS_GPTP_CAPABLE_MASK    0x000000FFu
#define ATW_BMCA_NBR_STATUS_ONE_STEP_RX_SHIFT    8
#define ATW_BMCA_NBR_STATUS_ONE_STEP_RX_MASK     0x0000FF00u
#define ATW_BMCA_NBR_STATUS_DEMOTED_SHIFT        16
#define ATW_BMCA_NBR_STATUS_DEMOTED_MASK         0x00FF0000u
#define ATW_BMCA_SIG_RECEIPT_TIMEOUT(d)          (ATW_BMCA_BASE + 0x80u * (d) + 0x04Cu) /* RW */
#define ATW_BMCA_RX_ANNOUNCE(d)                  (ATW_BMCA_BASE + 0x80u * (d) + 0x060u) /* RC */
#define ATW_BMCA_DISCARD_STEPS(d)                (ATW_BMCA_BASE + 0x80u * (d) + 0x064u) /* RC */
#define ATW_BMCA_DISCARD_OWN(d)                  (ATW_BMCA_BASE + 0x80u * (d) + 0x068u) /* RC */
#define ATW_BMCA_DISCARD_LOOP(d)                 (ATW_BMCA_BASE + 0x80u * (d) + 0x06Cu) /* RC */
#define ATW_BMCA_ANN_TIMEOUT(d)                  (ATW_BMCA_BASE + 0x80u * (d) + 0x070u) /* RC */
#define ATW_BMCA_TX_ANNOUNCE(d)                  (ATW_BMCA_BASE + 0x80u * (d) + 0x074u) /* RC */
#define ATW_BMCA_RX_SIGNALING(d)                 (ATW_BMCA_BASE + 0x80u * (d) + 0x078u) /* RC */
#define ATW_BMCA_TX_SIGNALING(d)                 (ATW_BMCA_BASE + 0x80u * (d) + 0x07Cu) /* RC */

/* Peer delay registers */
#define ATW_PDELAY_PD_CFG                        (ATW_PDELAY_BASE + 0x000u) /* RW */
#define ATW_PDELAY_PD_CFG_ENABLE_SHIFT           0
#define ATW_PDELAY_PD_CFG_ENABLE_MASK            0x00000001u
#define ATW_PDELAY_PD_INTERVAL                   (ATW_PDELAY_BASE + 0x004u) /* RW */
#define ATW_PDELAY_PD_LOG_INTERVAL               (ATW_PDELAY_BASE + 0x008u) /* RW */
#define ATW_PDELAY_PD_LOG_INTERVAL_SHIFT         0
#define ATW_PDELAY_PD_LOG_INTERVAL_MASK          0x000000FFu
#define ATW_PDELAY_PD_TIMEOUT                    (ATW_PDELAY_BASE + 0x00Cu) /* RW */
#define ATW_PDELAY_PD_NRR_WINDOW                 (ATW_PDELAY_BASE + 0x010u) /* RW */
#define ATW_PDELAY_PD_NRR_WINDOW_SHIFT           0
#define ATW_PDELAY_PD_NRR_WINDOW_MASK            0x000000FFu
#define ATW_PDELAY_ALLOWED_LOST                  (ATW_PDELAY_BASE + 0x014u) /* RW */
#define ATW_PDELAY_ALLOWED_LOST_SHIFT            0
#define ATW_PDELAY_ALLOWED_LOST_MASK             0x000000FFu
#define ATW_PDELAY_MULTI_RESP_LIMIT              (ATW_PDELAY_BASE + 0x018u) /* RW */
#define ATW_PDELAY_MULTI_RESP_LIMIT_SHIFT        0
#define ATW_PDELAY_MULTI_RESP_LIMIT_MASK         0x000000FFu
#define ATW_PDELAY_PD_PAUSE                      (ATW_PDELAY_BASE + 0x01Cu) /* RW */
#define ATW_PDELAY_PD_DELAY_THRESH               (ATW_PDELAY_BASE + 0x020u) /* RW */
#define ATW_PDELAY_PD_GATE                       (ATW_PDELAY_BASE + 0x024u) /* RW */
#define ATW_PDELAY_PD_GATE_LIMIT                 (ATW_PDELAY_BASE + 0x028u) /* RW */
#define ATW_PDELAY_PD_GATE_LIMIT_SHIFT           0
#define ATW_PDELAY_PD_GATE_LIMIT_MASK            0x000000FFu
#define ATW_PDELAY_MEAN_LINK_DELAY_LO(p)         (ATW_PDELAY_BASE + 0x100u + 0x40u * (p) + 0x000u) /* RO */
#define ATW_PDELAY_MEAN_LINK_DELAY_HI(p)         (ATW_PDELAY_BASE + 0x100u + 0x40u * (p) + 0x004u) /* RO */
#define ATW_PDELAY_NRR(p)                        (ATW_PDELAY_BASE + 0x100u + 0x40u * (p) + 0x008u) /* RO */
#define ATW_PDELAY_STATUS(p)                     (ATW_PDELAY_BASE + 0x100u + 0x40u * (p) + 0x00Cu) /* RO */
#define ATW_PDELAY_STATUS_AS_CAPABLE_SHIFT       0
#define ATW_PDELAY_STATUS_AS_CAPABLE_MASK        0x00000001u
#define ATW_PDELAY_STATUS_DELAY_VALID_SHIFT      1
#define ATW_PDELAY_STATUS_DELAY_VALID_MASK       0x00000002u
#define ATW_PDELAY_STATUS_RATIO_VALID_SHIFT      2
#define ATW_PDELAY_STATUS_RATIO_VALID_MASK       0x00000004u
#define ATW_PDELAY_STATUS_BLOCKED_SHIFT          3
#define ATW_PDELAY_STATUS_BLOCKED_MASK           0x00000008u
#define ATW_PDELAY_STATUS_PAUSED_SHIFT           4
#define ATW_PDELAY_STATUS_PAUSED_MASK            0x00000010u
#define ATW_PDELAY_STATUS_LOST_RUN_SHIFT   8
#define ATW_PDELAY_STATUS_LOST_RUN_MASK    0x0000FF00u
#define ATW_PDELAY_STATUS_MULTI_RESP_RUN_SHIFT 16
#define ATW_PDELAY_STATUS_MULTI_RESP_RUN_MASK 0x00FF0000u
#define ATW_PDELAY_STATUS_OUTLIER_RUN_SHIFT 24
#define ATW_PDELAY_STATUS_OUTLIER_RUN_MASK 0xFF000000u
#define ATW_PDELAY_TX_REQ(p)                     (ATW_PDELAY_BASE + 0x100u + 0x40u * (p) + 0x010u) /* RC */
#define ATW_PDELAY_RX_RESP(p)                    (ATW_PDELAY_BASE + 0x100u + 0x40u * (p) + 0x014u) /* RC */
#define ATW_PDELAY_RX_RESP_FU(p)                 (ATW_PDELAY_BASE + 0x100u + 0x40u * (p) + 0x018u) /* RC */
#define ATW_PDELAY_LOST(p)                       (ATW_PDELAY_BASE + 0x100u + 0x40u * (p) + 0x01Cu) /* RC */
#define ATW_PDELAY_MULTI_RESP(p)                 (ATW_PDELAY_BASE + 0x100u + 0x40u * (p) + 0x020u) /* RC */
#define ATW_PDELAY_RX_REQ(p)                     (ATW_PDELAY_BASE + 0x100u + 0x40u * (p) + 0x024u) /* RC */
#define ATW_PDELAY_TX_RESP(p)                    (ATW_PDELAY_BASE + 0x100u + 0x40u * (p) + 0x028u) /* RC */
#define ATW_PDELAY_OUTLIER(p)                    (ATW_PDELAY_BASE + 0x100u + 0x40u * (p) + 0x02Cu) /* RC */
#define ATW_PDELAY_REC_MISMATCH(p)               (ATW_PDELAY_BASE + 0x100u + 0x40u * (p) + 0x030u) /* RC */
#define ATW_PDELAY_REQ_REPEAT(p)                 (ATW_PDELAY_BASE + 0x100u + 0x40u * (p) + 0x034u) /* RC */

/* Monitor registers */
#define ATW_MON_CFG                              (ATW_MON_BASE + 0x000u) /* RW */
#define ATW_MON_CFG_COMPARE_ENABLE_SHIFT         0
#define ATW_MON_CFG_COMPARE_ENABLE_MASK          0x00000001u
#define ATW_MON_CFG_PPS_ENABLE_SHIFT             1
#define ATW_MON_CFG_PPS_ENABLE_MASK              0x00000002u
#define ATW_MON_PRIMARY                          (ATW_MON_BASE + 0x004u) /* RW */
#define ATW_MON_PRIMARY_SHIFT                    0
#define ATW_MON_PRIMARY_MASK                     0x00000003u
#define ATW_MON_SECONDARY                        (ATW_MON_BASE + 0x008u) /* RW */
#define ATW_MON_SECONDARY_SHIFT                  0
#define ATW_MON_SECONDARY_MASK                   0x00000003u
#define ATW_MON_THRESHOLD                        (ATW_MON_BASE + 0x00Cu) /* RW */
#define ATW_MON_THRESHOLD_SHIFT                  0
#define ATW_MON_THRESHOLD_MASK                   0x3FFFFFFFu
#define ATW_MON_PERSIST                          (ATW_MON_BASE + 0x010u) /* RW */
#define ATW_MON_PERSIST_SHIFT                    0
#define ATW_MON_PERSIST_MASK                     0x0000FFFFu
#define ATW_MON_PERIOD                           (ATW_MON_BASE + 0x014u) /* RW */
#define ATW_MON_STATUS                           (ATW_MON_BASE + 0x018u) /* RO/W1C */
#define ATW_MON_STATUS_FAULT_SHIFT               0
#define ATW_MON_STATUS_FAULT_MASK                0x00000001u
#define ATW_MON_STATUS_ACTIVE_SHIFT              1
#define ATW_MON_STATUS_ACTIVE_MASK               0x00000002u
#define ATW_MON_STATUS_RUN_SHIFT 16
#define ATW_MON_STATUS_RUN_MASK 0xFFFF0000u
#define ATW_MON_DIFF                             (ATW_MON_BASE + 0x01Cu) /* RO */
#define ATW_MON_FAULTS                           (ATW_MON_BASE + 0x020u) /* RC */
#define ATW_MON_COMPARES                         (ATW_MON_BASE + 0x024u) /* RC */
#define ATW_MON_PPS_DOMAIN                       (ATW_MON_BASE + 0x030u) /* RW */
#define ATW_MON_PPS_DOMAIN_SHIFT                 0
#define ATW_MON_PPS_DOMAIN_MASK                  0x00000003u
#define ATW_MON_PPS_AVG                          (ATW_MON_BASE + 0x034u) /* RW */
#define ATW_MON_PPS_AVG_SHIFT                    0
#define ATW_MON_PPS_AVG_MASK                     0x0000000Fu
#define ATW_MON_PPS_OFFSET                       (ATW_MON_BASE + 0x038u) /* RO */
#define ATW_MON_PPS_LAST                         (ATW_MON_BASE + 0x03Cu) /* RO */
#define ATW_MON_PPS_EDGES                        (ATW_MON_BASE + 0x040u) /* RC */
#define ATW_MON_PPS_AVERAGES                     (ATW_MON_BASE + 0x044u) /* RC */
#define ATW_MON_MAX_TE_LO(d)                     (ATW_MON_BASE + 0x8u * (d) + 0x100u) /* RC */
#define ATW_MON_MAX_TE_HI(d)                     (ATW_MON_BASE + 0x8u * (d) + 0x104u) /* RC */

/* Timing I/O registers */
#define ATW_IO_OUT_CFG(k)                        (ATW_IO_BASE + 0x20u * (k) + 0x000u) /* RW */
#define ATW_IO_OUT_CFG_ENABLE_SHIFT              0
#define ATW_IO_OUT_CFG_ENABLE_MASK               0x00000001u
#define ATW_IO_OUT_CFG_DOMAIN_SHIFT              1
#define ATW_IO_OUT_CFG_DOMAIN_MASK               0x00000006u
#define ATW_IO_OUT_START_NS(k)                   (ATW_IO_BASE + 0x20u * (k) + 0x004u) /* RW */
#define ATW_IO_OUT_START_NS_SHIFT                0
#define ATW_IO_OUT_START_NS_MASK                 0x3FFFFFFFu
#define ATW_IO_OUT_START_LO(k)                   (ATW_IO_BASE + 0x20u * (k) + 0x008u) /* RW */
#define ATW_IO_OUT_START_HI(k)                   (ATW_IO_BASE + 0x20u * (k) + 0x00Cu) /* RW */
#define ATW_IO_OUT_START_HI_SHIFT                0
#define ATW_IO_OUT_START_HI_MASK                 0x0000FFFFu
#define ATW_IO_OUT_PERIOD_LO(k)                  (ATW_IO_BASE + 0x20u * (k) + 0x010u) /* RW */
#define ATW_IO_OUT_PERIOD_HI(k)                  (ATW_IO_BASE + 0x20u * (k) + 0x014u) /* RW */
#define ATW_IO_OUT_PERIOD_HI_SHIFT               0
#define ATW_IO_OUT_PERIOD_HI_MASK                0x00000003u
#define ATW_IO_OUT_WIDTH(k)                      (ATW_IO_BASE + 0x20u * (k) + 0x018u) /* RW */
#define ATW_IO_OUT_WIDTH_SHIFT                   0
#define ATW_IO_OUT_WIDTH_MASK                    0x3FFFFFFFu
#define ATW_IO_OUT_STATUS(k)                     (ATW_IO_BASE + 0x20u * (k) + 0x01Cu) /* RO */
#define ATW_IO_OUT_STATUS_ARMED_SHIFT            0
#define ATW_IO_OUT_STATUS_ARMED_MASK             0x00000001u
#define ATW_IO_OUT_STATUS_OUTPUT_LEVEL_SHIFT     1
#define ATW_IO_OUT_STATUS_OUTPUT_LEVEL_MASK      0x00000002u
#define ATW_IO_EVENT_CFG(k)                      (ATW_IO_BASE + 0x4u * (k) + 0x080u) /* RW */
#define ATW_IO_EVENT_CFG_ENABLE_SHIFT            0
#define ATW_IO_EVENT_CFG_ENABLE_MASK             0x00000001u
#define ATW_IO_EVENT_CFG_DOMAIN_SHIFT            1
#define ATW_IO_EVENT_CFG_DOMAIN_MASK             0x00000006u
#define ATW_IO_EVENT_CFG_LOCAL_SHIFT             3
#define ATW_IO_EVENT_CFG_LOCAL_MASK              0x00000008u
#define ATW_IO_EVENT_CFG_FILTER_SHIFT            16
#define ATW_IO_EVENT_CFG_FILTER_MASK             0xFFFF0000u
#define ATW_IO_EVENT_INFO                        (ATW_IO_BASE + 0x090u)  /* RO */
#define ATW_IO_EVENT_INFO_VALID_SHIFT            0
#define ATW_IO_EVENT_INFO_VALID_MASK             0x00000001u
#define ATW_IO_EVENT_INFO_STEP_EPOCH_SHIFT       4
#define ATW_IO_EVENT_INFO_STEP_EPOCH_MASK        0x000000F0u
#define ATW_IO_EVENT_INFO_DOMAIN_SHIFT           8
#define ATW_IO_EVENT_INFO_DOMAIN_MASK            0x00000300u
#define ATW_IO_EVENT_INFO_LOCAL_SHIFT            10
#define ATW_IO_EVENT_INFO_LOCAL_MASK             0x00000400u
#define ATW_IO_EVENT_INFO_INPUT_SHIFT            11
#define ATW_IO_EVENT_INFO_INPUT_MASK             0x00001800u
#define ATW_IO_EVENT_FRAC                        (ATW_IO_BASE + 0x094u)  /* RO */
#define ATW_IO_EVENT_FRAC_SHIFT                  0
#define ATW_IO_EVENT_FRAC_MASK                   0x0000FFFFu
#define ATW_IO_EVENT_NS                          (ATW_IO_BASE + 0x098u)  /* RO */
#define ATW_IO_EVENT_NS_SHIFT                    0
#define ATW_IO_EVENT_NS_MASK                     0x3FFFFFFFu
#define ATW_IO_EVENT_SEC_LO                      (ATW_IO_BASE + 0x09Cu)  /* RO */
#define ATW_IO_EVENT_SEC_HI                      (ATW_IO_BASE + 0x0A0u)  /* RO */
#define ATW_IO_EVENT_SEC_HI_SHIFT                0
#define ATW_IO_EVENT_SEC_HI_MASK                 0x0000FFFFu
#define ATW_IO_EVENT_LEVEL                       (ATW_IO_BASE + 0x0A4u)  /* RO */
#define ATW_IO_EVENT_DROPS                       (ATW_IO_BASE + 0x0A8u)  /* RC */
#define ATW_IO_REALIGNS                          (ATW_IO_BASE + 0x0ACu)  /* RC */
#define ATW_IO_GATE_CFG(p)                       (ATW_IO_BASE + 0x20u * (p) + 0x100u) /* RW */
#define ATW_IO_GATE_CFG_ENABLE_SHIFT             0
#define ATW_IO_GATE_CFG_ENABLE_MASK              0x00000001u
#define ATW_IO_GATE_CFG_DOMAIN_SHIFT             1
#define ATW_IO_GATE_CFG_DOMAIN_MASK              0x00000006u
#define ATW_IO_GATE_BASE_NS(p)                   (ATW_IO_BASE + 0x20u * (p) + 0x104u) /* RW */
#define ATW_IO_GATE_BASE_NS_SHIFT                0
#define ATW_IO_GATE_BASE_NS_MASK                 0x3FFFFFFFu
#define ATW_IO_GATE_BASE_LO(p)                   (ATW_IO_BASE + 0x20u * (p) + 0x108u) /* RW */
#define ATW_IO_GATE_BASE_HI(p)                   (ATW_IO_BASE + 0x20u * (p) + 0x10Cu) /* RW */
#define ATW_IO_GATE_BASE_HI_SHIFT                0
#define ATW_IO_GATE_BASE_HI_MASK                 0x0000FFFFu
#define ATW_IO_GATE_CYCLE(p)                     (ATW_IO_BASE + 0x20u * (p) + 0x110u) /* RW */
#define ATW_IO_GATE_STARTS(p)                    (ATW_IO_BASE + 0x20u * (p) + 0x114u) /* RC */
#define ATW_IO_GATE_STATUS(p)                    (ATW_IO_BASE + 0x20u * (p) + 0x11Cu) /* RO */
#define ATW_IO_GATE_STATUS_ARMED_SHIFT           0
#define ATW_IO_GATE_STATUS_ARMED_MASK            0x00000001u

/* Port RX registers */
#define ATW_RX_FRAMES(p)                         (ATW_PORT_BASE(p) + 0x000u) /* RC */
#define ATW_RX_PTP(p)                            (ATW_PORT_BASE(p) + 0x004u) /* RC */
#define ATW_RX_GOOD(p)                           (ATW_PORT_BASE(p) + 0x008u) /* RC */
#define ATW_RX_ERR_FCS(p)                        (ATW_PORT_BASE(p) + 0x00Cu) /* RC */
#define ATW_RX_ERR_TRUNCATED(p)                  (ATW_PORT_BASE(p) + 0x010u) /* RC */
#define ATW_RX_ERR_VERSION(p)                    (ATW_PORT_BASE(p) + 0x014u) /* RC */
#define ATW_RX_ERR_TYPE(p)                       (ATW_PORT_BASE(p) + 0x018u) /* RC */
#define ATW_RX_ERR_LENGTH(p)                     (ATW_PORT_BASE(p) + 0x01Cu) /* RC */
#define ATW_RX_ERR_DOMAIN(p)                     (ATW_PORT_BASE(p) + 0x020u) /* RC */
#define ATW_RX_ERR_SDO(p)                        (ATW_PORT_BASE(p) + 0x024u) /* RC */
#define ATW_RX_ERR_RESERVED(p)                   (ATW_PORT_BASE(p) + 0x028u) /* RC */
#define ATW_RX_DROP_PDELAY(p)                    (ATW_PORT_BASE(p) + 0x02Cu) /* RC */
#define ATW_RX_DROP_SYNC(p)                      (ATW_PORT_BASE(p) + 0x030u) /* RC */
#define ATW_RX_DROP_ANNOUNCE(p)                  (ATW_PORT_BASE(p) + 0x034u) /* RC */
#define ATW_RX_TRACE_DROP(p)                     (ATW_PORT_BASE(p) + 0x038u) /* RC */
#define ATW_RX_DROP_EPOCH(p)                     (ATW_PORT_BASE(p) + 0x03Cu) /* RC */

/* Port TSU registers */
#define ATW_TSU_RX_LAT_1G(p)                     (ATW_PORT_BASE(p) + 0x100u) /* RW */
#define ATW_TSU_RX_LAT_100M(p)                   (ATW_PORT_BASE(p) + 0x104u) /* RW */
#define ATW_TSU_TX_LAT_1G(p)                     (ATW_PORT_BASE(p) + 0x108u) /* RW */
#define ATW_TSU_TX_LAT_100M(p)                   (ATW_PORT_BASE(p) + 0x10Cu) /* RW */
#define ATW_TSU_ASYMMETRY(p)                     (ATW_PORT_BASE(p) + 0x110u) /* RW */
#define ATW_TSU_SW_TS_TAG(p)                     (ATW_PORT_BASE(p) + 0x120u) /* RO */
#define ATW_TSU_SW_TS_TAG_VALID_SHIFT            31
#define ATW_TSU_SW_TS_TAG_VALID_MASK             0x80000000u
#define ATW_TSU_SW_TS_TAG_TAG_SHIFT              0
#define ATW_TSU_SW_TS_TAG_TAG_MASK               0x0000FFFFu
#define ATW_TSU_SW_TS_FRAC(p)                    (ATW_PORT_BASE(p) + 0x124u) /* RO */
#define ATW_TSU_SW_TS_FRAC_SHIFT                 0
#define ATW_TSU_SW_TS_FRAC_MASK                  0x0000FFFFu
#define ATW_TSU_SW_TS_NS(p)                      (ATW_PORT_BASE(p) + 0x128u) /* RO */
#define ATW_TSU_SW_TS_NS_SHIFT                   0
#define ATW_TSU_SW_TS_NS_MASK                    0x3FFFFFFFu
#define ATW_TSU_SW_TS_SEC_LO(p)                  (ATW_PORT_BASE(p) + 0x12Cu) /* RO */
#define ATW_TSU_SW_TS_SEC_HI(p)                  (ATW_PORT_BASE(p) + 0x130u) /* RO */
#define ATW_TSU_SW_TS_SEC_HI_SHIFT               0
#define ATW_TSU_SW_TS_SEC_HI_MASK                0x0000FFFFu
#define ATW_TSU_SW_TS_LEVEL(p)                   (ATW_PORT_BASE(p) + 0x134u) /* RO */
#define ATW_TSU_PHASE_LATE(p)                    (ATW_PORT_BASE(p) + 0x140u) /* RC */
#define ATW_TSU_REC_DROP(p)                      (ATW_PORT_BASE(p) + 0x144u) /* RC */
#define ATW_TSU_SW_DROP(p)                       (ATW_PORT_BASE(p) + 0x148u) /* RC */

/* Port TX registers */
#define ATW_TX_SRC_MAC_LO(p)                     (ATW_PORT_BASE(p) + 0x200u) /* RW */
#define ATW_TX_SRC_MAC_HI(p)                     (ATW_PORT_BASE(p) + 0x204u) /* RW */
#define ATW_TX_SRC_MAC_HI_SHIFT                  0
#define ATW_TX_SRC_MAC_HI_MASK                   0x0000FFFFu
#define ATW_TX_MAC_FAIR(p)                       (ATW_PORT_BASE(p) + 0x208u) /* RW */
#define ATW_TX_MAC_FAIR_SHIFT                    0
#define ATW_TX_MAC_FAIR_MASK                     0x000000FFu
#define ATW_TX_PD_RESP_SPACING(p)                (ATW_PORT_BASE(p) + 0x20Cu) /* RW */
#define ATW_TX_SENT(p, i)                        (ATW_PORT_BASE(p) + 0x4u * (i) + 0x220u) /* RC */
#define ATW_TX_RESP_DROP(p)                      (ATW_PORT_BASE(p) + 0x240u) /* RC */
#define ATW_TX_STALE_DROP(p)                     (ATW_PORT_BASE(p) + 0x244u) /* RC */
#define ATW_TX_HEADLESS_DROP(p)                  (ATW_PORT_BASE(p) + 0x248u) /* RC */
#define ATW_TX_MAC_FRAMES(p)                     (ATW_PORT_BASE(p) + 0x24Cu) /* RC */
#define ATW_TX_TRACE_UNDERRUN(p)                 (ATW_PORT_BASE(p) + 0x250u) /* RC */

/* Port editor registers */
#define ATW_EDIT_TC_CFG(p)                       (ATW_PORT_BASE(p) + 0x300u) /* RW */
#define ATW_EDIT_TC_CFG_E2E_SHIFT 0
#define ATW_EDIT_TC_CFG_E2E_MASK 0x00000001u
#define ATW_EDIT_TC_CFG_P2P_SHIFT 1
#define ATW_EDIT_TC_CFG_P2P_MASK 0x00000002u
#define ATW_EDIT_EDITED(p)                       (ATW_PORT_BASE(p) + 0x310u) /* RC */
#define ATW_EDIT_CSUM_UPDATED(p)                 (ATW_PORT_BASE(p) + 0x314u) /* RC */
#define ATW_EDIT_SKIPPED(p)                      (ATW_PORT_BASE(p) + 0x318u) /* RC */


/* Global field helpers */
#define ATW_ID_VALUE                             0x41545750u
#define ATW_PORT_RESET_PORT(p)                   (1u << (p))
#define ATW_DOM_RESET_DOM(d)                     (1u << (d))
#define ATW_EPOCHS_PORT_SHIFT(p)                 (4u * (p))
#define ATW_EPOCHS_PORT_MASK(p)                  (0xFu << (4u * (p)))
#define ATW_DOM_EPOCHS_DOM_SHIFT(d)              (4u * (d))
#define ATW_DOM_EPOCHS_DOM_MASK(d)               (0xFu << (4u * (d)))

/* Port roles, two bits per port in BMCA PORT_ROLE(d) and ROLE_STATUS(d) */
#define ATW_BMCA_ROLE_SHIFT(p)                   (2u * (p))
#define ATW_BMCA_ROLE_MASK(p)                    (0x3u << (2u * (p)))
#define ATW_ROLE_DISABLED                        0u
#define ATW_ROLE_MASTER                          1u
#define ATW_ROLE_SLAVE                           2u
#define ATW_ROLE_PASSIVE                         3u

/* Clock commands, values of ATW_CLK_CMD(d) */
#define ATW_CLK_CMD_LOAD                         1u
#define ATW_CLK_CMD_STEP                         2u
#define ATW_CLK_CMD_SLEW                         3u
#define ATW_CLK_SNAPSHOT_CAPTURE                 1u

#endif
