/* ==========================================================================
 * pk_regs.h : slice register map for software
 * ========================================================================== */
#ifndef PK_REGS_H
#define PK_REGS_H

/* --------------------------------------------------------------------------
 * Global registers
 * -------------------------------------------------------------------------- */
#define PK_REG_ID            0x0000u
#define PK_REG_CTRL          0x0004u
#define PK_REG_TRAIN_CFG     0x0008u
#define PK_REG_STATUS        0x000Cu
#define PK_REG_IRQ_STATUS    0x0010u
#define PK_REG_IRQ_ENABLE    0x0014u
#define PK_REG_LATENCY       0x0018u
#define PK_REG_PROTO         0x001Cu
#define PK_REG_TIMING        0x0020u
#define PK_REG_REFRESH       0x0024u
#define PK_REG_PHYUPD        0x0028u
#define PK_REG_PHYUPD_TIME   0x002Cu
#define PK_REG_TERM          0x0030u
#define PK_REG_RETRAIN       0x0034u
#define PK_REG_SWEEP         0x0040u
#define PK_REG_SPAN          0x0044u
#define PK_REG_PATTERN       0x0048u
#define PK_REG_VICTIM        0x004Cu
#define PK_REG_TRAIN_CLOCKS  0x0050u
#define PK_REG_RESTORE_GATE  0x0054u
#define PK_REG_TRACK         0x0060u
#define PK_REG_VERIFY        0x0064u
#define PK_REG_MON_CFG       0x0080u
#define PK_REG_LANE_ALARM    0x0084u
#define PK_REG_SLICE_ALARM   0x0088u
#define PK_REG_ALARMS        0x008Cu
#define PK_REG_SLICE_WINDOW  0x0090u
#define PK_REG_CRC_RD0       0x0094u
#define PK_REG_CRC_RD1       0x0098u
#define PK_REG_CRC_WR0       0x009Cu
#define PK_REG_CRC_WR1       0x00A0u
#define PK_REG_EYE_CFG       0x00C0u
#define PK_REG_EYE_STATUS    0x00C4u
#define PK_REG_LANE_PASS     0x00E0u
#define PK_REG_LANE_DEAD     0x00E4u
#define PK_REG_LANE_CLAMP    0x00E8u
#define PK_REG_LANE_LIMIT    0x00ECu

#define PK_ID_VALUE          0x504B0100u

/* --------------------------------------------------------------------------
 * Per-lane registers, lane 0..17
 * -------------------------------------------------------------------------- */
#define PK_LANE_BASE(l)      (0x0100u + 0x40u * (unsigned)(l))
#define PK_LN_LIVE_RX        0x00u
#define PK_LN_LIVE_TX        0x04u
#define PK_LN_SHADOW_RX      0x08u
#define PK_LN_SHADOW_TX      0x0Cu
#define PK_LN_PREV_RX        0x10u
#define PK_LN_PREV_TX        0x14u
#define PK_LN_RESTORE_RX     0x18u
#define PK_LN_RESTORE_TX     0x1Cu
#define PK_LN_EDGE_RX        0x20u
#define PK_LN_EDGE_THR       0x24u
#define PK_LN_EDGE_TX        0x28u
#define PK_LN_OFFSET         0x2Cu
#define PK_LN_LANE_STAT      0x30u
#define PK_LN_ILLEGAL        0x34u
#define PK_LN_WINDOW         0x38u

/* --------------------------------------------------------------------------
 * Eye-scan RAM window
 * -------------------------------------------------------------------------- */
#define PK_EYE_RAM_BASE      0x8000u
#define PK_EYE_RAM_WORDS     2048u

/* --------------------------------------------------------------------------
 * Fields
 * -------------------------------------------------------------------------- */
#define PK_CTRL_TRAIN_START    (1u << 0)
#define PK_CTRL_RESTORE_START  (1u << 1)
#define PK_CTRL_UPDATE_REQ     (1u << 2)
#define PK_CTRL_EYE_START      (1u << 3)
#define PK_CTRL_MON_CLEAR      (1u << 4)
#define PK_CTRL_EYE_ABORT      (1u << 5)

#define PK_TRAIN_STEP_EN(n)    (1u << (n))
#define PK_TRAIN_RESTART_LSB   12
#define PK_TRAIN_RETRIES_LSB   16

#define PK_STATUS_INIT_COMPLETE (1u << 0)
#define PK_STATUS_TRAINING      (1u << 1)
#define PK_STATUS_STEP_LSB      4
#define PK_STATUS_UPD_WINDOW    (1u << 8)
#define PK_STATUS_RETRAIN_LSB   9
#define PK_STATUS_EYE_BUSY      (1u << 11)

#define PK_EYE_RESULT(v)        ((v) & 0x3u)
#define PK_EYE_RESULT_NONE      0u
#define PK_EYE_RESULT_COMPLETE  1u
#define PK_EYE_RESULT_ABORTED   2u
#define PK_EYE_RESULT_REFUSED   3u
#define PK_EYE_PENDING          (1u << 4)
#define PK_EYE_LANE(v)          (((v) >> 8) & 0x1Fu)
#define PK_EYE_LOWER            (1u << 13)

#define PK_IRQ_TRAIN_DONE      (1u << 0)
#define PK_IRQ_DEAD_LANE       (1u << 1)
#define PK_IRQ_PROTO           (1u << 2)
#define PK_IRQ_UPD_TIMEOUT     (1u << 3)
#define PK_IRQ_UPD_DEADLINE    (1u << 4)
#define PK_IRQ_CLAMP           (1u << 5)
#define PK_IRQ_LIMIT           (1u << 6)
#define PK_IRQ_ALARM           (1u << 7)
#define PK_IRQ_ESCALATION      (1u << 8)
#define PK_IRQ_EYE_DONE        (1u << 9)
#define PK_IRQ_ROLLBACK        (1u << 10)

#define PK_LATENCY_WRLAT(v)    ((v) & 0xFu)
#define PK_LATENCY_GATE(v)     (((v) >> 8) & 0x3Fu)
#define PK_LATENCY_RDLAT(v)    (((v) >> 16) & 0x7Fu)

#define PK_PROTO_CMD_OWNED     (1u << 0)
#define PK_PROTO_RDDATA_EN     (1u << 1)
#define PK_PROTO_WRDATA_EN     (1u << 2)
#define PK_PROTO_EDC_COLLIDE   (1u << 3)
#define PK_PROTO_ACK_NO_REQ    (1u << 4)

#define PK_TIMING(cmd_delay, rl, wl, wcrcl, settle) \
  (((unsigned)(cmd_delay) & 0xFu) | (((unsigned)(rl) & 0x1Fu) << 4) | \
   (((unsigned)(wl) & 0xFu) << 12) | (((unsigned)(wcrcl) & 0xFu) << 16) | \
   (((unsigned)(settle) & 0xFu) << 24))

#define PK_REFRESH(trefi, trfc) \
  (((unsigned)(trefi) & 0xFFFFu) | (((unsigned)(trfc) & 0xFFFFu) << 16))

#define PK_PHYUPD(timeout, deadline, ack_latency) \
  (((unsigned)(timeout) & 0xFFFFu) | (((unsigned)(deadline) & 0xFFu) << 16) | \
   (((unsigned)(ack_latency) & 0xFu) << 24))

#define PK_PHYUPD_TIME(backoff, min_interval) \
  (((unsigned)(backoff) & 0xFFFFu) | (((unsigned)(min_interval) & 0xFFFFu) << 16))

#define PK_SWEEP(bursts, tol, min_width, half_level) \
  (((unsigned)(bursts) & 0xFu) | (((unsigned)(tol) & 0xFFu) << 4) | \
   (((unsigned)(min_width) & 0xFFu) << 12) | (((unsigned)(half_level) & 0x7Fu) << 20))

#define PK_SPAN(read_span, write_span) \
  (((unsigned)(read_span) & 0x3FFu) | (((unsigned)(write_span) & 0x3FFu) << 16))

#define PK_TRACK(en, hyst, margin, floor, range) \
  (((unsigned)(en) & 1u) | (((unsigned)(hyst) & 7u) << 1) | \
   (((unsigned)(margin) & 0xFFu) << 4) | (((unsigned)(floor) & 0xFu) << 12) | \
   (((unsigned)(range) & 0xFFu) << 16))

#define PK_MON_CFG(bucket_log2, alarm_en) \
  (((unsigned)(bucket_log2) & 0xFu) | (((unsigned)(alarm_en) & 1u) << 8))

#define PK_LN_RX(rxph, thu, thl) \
  (((unsigned)(rxph) & 0x1FFFu) | (((unsigned)(thu) & 0x7Fu) << 16) | \
   (((unsigned)(thl) & 0x7Fu) << 24))
#define PK_LN_RX_PHASE(v)      ((v) & 0x1FFFu)
#define PK_LN_RX_UPPER(v)      (((v) >> 16) & 0x7Fu)
#define PK_LN_RX_LOWER(v)      (((v) >> 24) & 0x7Fu)
#define PK_LN_TX_PHASE(v)      ((v) & 0x3FFu)

/* Eye edges, written back before RESTORE_START */
#define PK_LN_EDGE_RX_V(lo, hi) \
  (((unsigned)(lo) & 0x1FFFu) | (((unsigned)(hi) & 0x1FFFu) << 16))
#define PK_LN_EDGE_THR_V(up_lo, up_hi, lo_lo, lo_hi) \
  (((unsigned)(up_lo) & 0x7Fu) | (((unsigned)(up_hi) & 0x7Fu) << 8) | \
   (((unsigned)(lo_lo) & 0x7Fu) << 16) | (((unsigned)(lo_hi) & 0x7Fu) << 24))
#define PK_LN_EDGE_TX_V(lo, hi) \
  (((unsigned)(lo) & 0x3FFu) | (((unsigned)(hi) & 0x3FFu) << 16))

#define PK_LN_STAT_PASS        (1u << 0)
#define PK_LN_STAT_DEAD        (1u << 1)
#define PK_LN_STAT_STEP(v)     (((v) >> 4) & 0xFu)
#define PK_LN_STAT_CLAMP       (1u << 8)
#define PK_LN_STAT_LIMIT       (1u << 9)
#define PK_LN_STAT_ALARM       (1u << 10)

#endif /* PK_REGS_H */
