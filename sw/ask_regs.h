/* Askeaton-DBA register map for software. */
#ifndef ASK_REGS_H
#define ASK_REGS_H

#include <stdint.h>

/* Global registers */
#define ASK_ID                 0x0000u
#define ASK_STATUS             0x0004u
#define ASK_FRAME_NUMBER       0x0008u
#define ASK_PASS_CYCLES        0x000Cu
#define ASK_FREE_CELLS         0x0010u
#define ASK_IRQ_STATUS         0x0014u
#define ASK_IRQ_ENABLE         0x0018u
#define ASK_UPLINK             0x001Cu
#define ASK_HANDOVER_CYCLE     0x0020u
#define ASK_RESERVE_CELLS      0x0024u
#define ASK_COMMIT             0x0028u
#define ASK_COMMIT_STATUS      0x002Cu
#define ASK_TBL_DATA(n)        (0x0040u + 4u * (n))
#define ASK_TBL_INDEX          0x0050u
#define ASK_TBL_CMD            0x0054u
#define ASK_VLAN_INVALID_DROPS 0x0080u
#define ASK_ADMIT_DROPS        0x0084u
#define ASK_RED_DROPS          0x0088u
#define ASK_STAT_INDEX         0x0100u
#define ASK_STAT_CMD           0x0104u
#define ASK_STAT_DATA(n)       (0x0110u + 4u * (n))

#define ASK_ID_VALUE           0x41534B31u

/* STATUS bits */
#define ASK_STATUS_INIT_DONE   (1u << 0)
#define ASK_STATUS_TABLE_BUSY  (1u << 1)
#define ASK_STATUS_TABLE_ERROR (1u << 2)
#define ASK_STATUS_STAT_BUSY   (1u << 3)

/* IRQ_STATUS and IRQ_ENABLE bits */
#define ASK_IRQ_PASS_LATE(p)      (1u << (0 + (p)))
#define ASK_IRQ_CLIPPED(p)        (1u << (4 + (p)))
#define ASK_IRQ_DELIM_FAULT(p)    (1u << (8 + (p)))
#define ASK_IRQ_RANGING(p)        (1u << (12 + (p)))
#define ASK_IRQ_VLAN_INVALID      (1u << 16)
#define ASK_IRQ_ADMIT_DROP        (1u << 17)
#define ASK_IRQ_RED_DROP          (1u << 18)
#define ASK_IRQ_REPORT_IGNORED    (1u << 19)
#define ASK_IRQ_DRIFT(p)          (1u << (20 + (p)))
#define ASK_IRQ_HANDOVER_CUT(p)   (1u << (24 + (p)))

/* Port registers */
#define ASK_PORT_BASE(p)          (0x1000u + 0x100u * (p))
#define ASK_PORT_CTRL(p)          (ASK_PORT_BASE(p) + 0x00u)
#define ASK_PORT_MAX_LENGTH(p)    (ASK_PORT_BASE(p) + 0x04u)
#define ASK_PORT_OVERHEAD(p)      (ASK_PORT_BASE(p) + 0x08u)
#define ASK_PORT_WINDOW(p)        (ASK_PORT_BASE(p) + 0x0Cu)
#define ASK_PORT_QUIET(p)         (ASK_PORT_BASE(p) + 0x10u)
#define ASK_PORT_ENCAP_WORDS(p)   (ASK_PORT_BASE(p) + 0x14u)
#define ASK_PORT_DEADLINE(p)      (ASK_PORT_BASE(p) + 0x18u)
#define ASK_PORT_FAULT_LIMIT(p)   (ASK_PORT_BASE(p) + 0x1Cu)
#define ASK_PORT_REPORT_LAG(p)    (ASK_PORT_BASE(p) + 0x20u)
#define ASK_PORT_DRIFT_LIMIT(p)   (ASK_PORT_BASE(p) + 0x24u)
#define ASK_PORT_IDLE_WORDS(p)    (ASK_PORT_BASE(p) + 0x28u)
#define ASK_PORT_RUNT_DROPS(p)    (ASK_PORT_BASE(p) + 0x40u)
#define ASK_PORT_FCS_DROPS(p)     (ASK_PORT_BASE(p) + 0x44u)
#define ASK_PORT_OVERSIZE_DROPS(p) (ASK_PORT_BASE(p) + 0x48u)
#define ASK_PORT_MEMBER_DROPS(p)  (ASK_PORT_BASE(p) + 0x4Cu)
#define ASK_PORT_MALFORMED_DROPS(p) (ASK_PORT_BASE(p) + 0x50u)
#define ASK_PORT_TRUNCATED_DROPS(p) (ASK_PORT_BASE(p) + 0x54u)
#define ASK_PORT_REPORTS_IGNORED(p) (ASK_PORT_BASE(p) + 0x58u)
#define ASK_PORT_DRIFT_EVENT(p)   (ASK_PORT_BASE(p) + 0x60u)
#define ASK_PORT_DRIFT_STATUS(p)  (ASK_PORT_BASE(p) + 0x64u)
#define ASK_PORT_RANGING_EVENT(p) (ASK_PORT_BASE(p) + 0x68u)
#define ASK_PORT_RANGING_STATUS(p) (ASK_PORT_BASE(p) + 0x6Cu)

#define ASK_PORT_CTRL_ENABLE      (1u << 0)
#define ASK_PORT_CTRL_RATE_LOW    (1u << 1)

/* DRIFT_EVENT and RANGING_EVENT, a read removes the event */
#define ASK_EVENT_VALID           (1u << 31)
#define ASK_DRIFT_TERMINAL(v)     (((v) >> 24) & 0x7Fu)
#define ASK_DRIFT_FRAME(v)        (((v) >> 16) & 0xFFu)
#define ASK_DRIFT_OFFSET(v)       ((int16_t)((v) & 0xFFFFu))
#define ASK_RANGING_FRAME(v)      (((v) >> 16) & 0x7FFFu)
#define ASK_RANGING_WORD(v)       ((v) & 0xFFFFu)

/* DRIFT_STATUS and RANGING_STATUS */
#define ASK_QUEUE_ENTRIES(v)      ((v) & 0xFFu)
#define ASK_QUEUE_DROPPED(v)      (((v) >> 16) & 0xFFFFu)

/* TBL_CMD */
#define ASK_TBL_CMD_WRITE         (1u << 8)

/* COMMIT and COMMIT_STATUS */
#define ASK_COMMIT_ARM            (1u << 0)
#define ASK_COMMIT_PENDING        (1u << 0)
#define ASK_COMMIT_ROWS(v)        (((v) >> 16) & 0x1FFu)
#define ASK_COMMIT_QUEUE_ROWS     256u

/* STAT_CMD */
#define ASK_STAT_CMD_VLAN         0u
#define ASK_STAT_CMD_GRANT        1u
#define ASK_STAT_CMD_AGG          2u
#define ASK_STAT_CMD_CLEAR        (1u << 8)
#define ASK_STAT_GRANT_ROW(p, i)  (512u * (p) + (i))
#define ASK_STAT_AGG_ROW(p, t)    (128u * (p) + (t))

enum ask_table {
  ASK_TBL_MEMBER = 0,
  ASK_TBL_VLAN = 1,
  ASK_TBL_POL_CFG = 2,
  ASK_TBL_QUEUE_ADM = 3,
  ASK_TBL_GROUP_ADM = 4,
  ASK_TBL_QUEUE_SCH = 5,
  ASK_TBL_PROFILE = 6,
  ASK_TBL_GROUP_SCALE = 7,
  ASK_TBL_DEMAND = 8,
  ASK_TBL_QUEUE_DEPTH = 9,
  ASK_TBL_GROUP_DEPTH = 10,
  ASK_TBL_TERMINAL = 11,
  ASK_TBL_POL_STATE = 12,
  ASK_TBL_AGG_CFG = 13,
  ASK_TBL_AGG_STATE = 14
};

/* Table indices */
#define ASK_MEMBER_INDEX(port, terminal)  (128u * (port) + (terminal))
#define ASK_PROFILE_INDEX(port, alloc)    (512u * (port) + (alloc))
#define ASK_TERMINAL_INDEX(port, terminal) (128u * (port) + (terminal))
#define ASK_AGG_INDEX(port, terminal)     (128u * (port) + (terminal))

/* VLAN row */
#define ASK_VLAN_POLICER_SHIFT    0
#define ASK_VLAN_QUEUE_SHIFT      12
#define ASK_VLAN_GROUP_SHIFT      20
#define ASK_VLAN_CLASS_SHIFT      25
#define ASK_VLAN_REMARK_DEI       (1u << 28)
#define ASK_VLAN_REMARK_PCP       (1u << 29)
#define ASK_VLAN_VALID            (1u << 30)
#define ASK_VLAN_AGGREGATE        (1u << 31)

/* Policer configuration row, bit positions in the 128-bit row */
#define ASK_POL_CIR_LSB           0
#define ASK_POL_PIR_LSB           35
#define ASK_POL_CBS_LSB           70
#define ASK_POL_PBS_LSB           94
#define ASK_POL_RED_DROP_BIT      118
#define ASK_POL_COLOR_AWARE_BIT   119
#define ASK_POL_FILL_BIT          120

/* Aggregate configuration row, the policer layout with enable in place of color_aware */
#define ASK_AGG_ENABLE_BIT        119

/* Queue admission row */
#define ASK_QADM_GREEN_ALPHA_LSB  0
#define ASK_QADM_YELLOW_ALPHA_LSB 4
#define ASK_QADM_GREEN_THRESH_LSB 8
#define ASK_QADM_YELLOW_THRESH_LSB 29

/* Group admission and group scaling rows */
#define ASK_GROUP_GREEN_THRESH_LSB  0
#define ASK_GROUP_YELLOW_THRESH_LSB 21
#define ASK_SCALE_LOWER_LSB         0
#define ASK_SCALE_UPPER_LSB         21

/* Queue scheduling row */
#define ASK_QSCH_QUANTUM_LSB      0
#define ASK_QSCH_LEVEL_LSB        14

/* Profile row */
#define ASK_PROF_MONITOR_STEP_LSB 0
#define ASK_PROF_MAXIMUM_LSB      16
#define ASK_PROF_NON_ASSURED_LSB  32
#define ASK_PROF_ASSURED_LSB      48
#define ASK_PROF_FIXED_LSB        70
#define ASK_PROF_WEIGHT_LSB       92
#define ASK_PROF_PHASE_LSB        100
#define ASK_PROF_INTERVAL_LOG_LSB 106
#define ASK_PROF_GROUP_LSB        109
#define ASK_PROF_TERMINAL_LSB     114
#define ASK_PROF_MODE_BIT         121
#define ASK_PROF_ENABLE_BIT       122

/* Terminal row */
#define ASK_TERM_FAULT_COUNT_LSB  0
#define ASK_TERM_OUTCOME_LSB      8
#define ASK_TERM_SUPPRESSED_BIT   10
#define ASK_TERM_OFFSET_LSB       11
#define ASK_TERM_DRIFT_BIT        27

#endif
