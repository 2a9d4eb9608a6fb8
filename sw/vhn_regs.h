#ifndef VHN_REGS_H
#define VHN_REGS_H

/* byte offsets of the 32-bit registers on the APB port */
#define VHN_REG_ID            0x000u
#define VHN_REG_STATUS        0x004u
#define VHN_REG_CTRL          0x008u
#define VHN_REG_PORT_SOCKET   0x010u
#define VHN_REG_SOCKET_EN     0x014u
#define VHN_REG_WAY_EN        0x018u
#define VHN_REG_CMD           0x01cu
#define VHN_REG_CMD_STATUS    0x020u
#define VHN_REG_PERF_CTRL     0x024u
#define VHN_REG_ERR_STATUS    0x028u
#define VHN_REG_ERR_INFO      0x02cu
#define VHN_REG_ERR_ADDR_LO   0x030u
#define VHN_REG_ERR_ADDR_HI   0x034u
#define VHN_REG_ERR_CLEAR     0x038u
#define VHN_REG_ERR_COUNT     0x03cu
#define VHN_REG_TIMEOUT       0x044u
#define VHN_REG_ERR_CLASS_BASE 0x050u
#define VHN_REG_AMAP0_BASE    0x100u
#define VHN_REG_AMAP1_BASE    0x200u
#define VHN_REG_PERF_BASE     0x300u

#define VHN_ID_VALUE          0x56484e01u

/* STATUS */
#define VHN_STATUS_INIT_DONE_SHIFT   0u
#define VHN_STATUS_INIT_DONE_MASK    (0x1u << VHN_STATUS_INIT_DONE_SHIFT)
#define VHN_STATUS_MODE_SHIFT        1u
#define VHN_STATUS_MODE_MASK         (0x3u << VHN_STATUS_MODE_SHIFT)
#define VHN_STATUS_EPOCH_SHIFT       3u
#define VHN_STATUS_EPOCH_MASK        (0x1u << VHN_STATUS_EPOCH_SHIFT)
#define VHN_STATUS_BUSY_SHIFT        4u
#define VHN_STATUS_BUSY_MASK         (0x1u << VHN_STATUS_BUSY_SHIFT)
#define VHN_STATUS_SYNC_FLOOD_SHIFT  5u
#define VHN_STATUS_SYNC_FLOOD_MASK   (0x1u << VHN_STATUS_SYNC_FLOOD_SHIFT)

/* CTRL */
#define VHN_CTRL_IRQ_EN_SHIFT         0u
#define VHN_CTRL_IRQ_EN_MASK          (0x1u << VHN_CTRL_IRQ_EN_SHIFT)
#define VHN_CTRL_SYNC_FLOOD_EN_SHIFT  1u
#define VHN_CTRL_SYNC_FLOOD_EN_MASK   (0x1u << VHN_CTRL_SYNC_FLOOD_EN_SHIFT)

/* PORT_SOCKET: a 3-bit socket ID per port, port p at bits 3p+2:3p */
#define VHN_PORTS                     8u
#define VHN_SOCKETS                   8u
#define VHN_PORT_SOCKET_W             3u
#define VHN_PORT_SOCKET_SHIFT(p)      (VHN_PORT_SOCKET_W * (p))
#define VHN_PORT_SOCKET_MASK(p)       (0x7u << VHN_PORT_SOCKET_SHIFT(p))
#define VHN_PORT_SOCKET_RESET         0x00fac688u

/* SOCKET_EN and WAY_EN */
#define VHN_SOCKET_EN_MASK            0xffu
#define VHN_PF_WAYS                   16u
#define VHN_WAY_EN_MASK               0xffffu

/* probe modes, in STATUS.MODE */
#define VHN_MODE_BROADCAST  0u
#define VHN_MODE_WARMUP     1u
#define VHN_MODE_DIRECTED   2u

/* CMD: opcode in bits 3:0, argument in bits 31:16 */
#define VHN_CMD_OP_SHIFT    0u
#define VHN_CMD_OP_MASK     (0xfu << VHN_CMD_OP_SHIFT)
#define VHN_CMD_ARG_SHIFT   16u
#define VHN_CMD_ARG_MASK    (0xffffu << VHN_CMD_ARG_SHIFT)
#define VHN_CMD_WORD(op, arg) \
  ((((unsigned)(op) << VHN_CMD_OP_SHIFT) & VHN_CMD_OP_MASK) | \
   (((unsigned)(arg) << VHN_CMD_ARG_SHIFT) & VHN_CMD_ARG_MASK))

#define VHN_CMD_NOP            0u
#define VHN_CMD_BROADCAST      1u
#define VHN_CMD_DIRECTED       2u
#define VHN_CMD_SET_WAYS       3u
#define VHN_CMD_ADD_SOCKET     4u
#define VHN_CMD_REMOVE_SOCKET  5u
#define VHN_CMD_EPOCH_SWITCH   6u

/* CMD_STATUS */
#define VHN_CMDST_BUSY_SHIFT     0u
#define VHN_CMDST_BUSY_MASK      (0x1u << VHN_CMDST_BUSY_SHIFT)
#define VHN_CMDST_REFUSED_SHIFT  1u
#define VHN_CMDST_REFUSED_MASK   (0x1u << VHN_CMDST_REFUSED_SHIFT)
#define VHN_CMDST_OP_SHIFT       4u
#define VHN_CMDST_OP_MASK        (0xfu << VHN_CMDST_OP_SHIFT)

/* ERR_STATUS, ERR_INFO, ERR_ADDR_LO/HI, ERR_CLEAR and ERR_COUNT */
#define VHN_ERRST_VALID_SHIFT        0u
#define VHN_ERRST_VALID_MASK         (0x1u << VHN_ERRST_VALID_SHIFT)
#define VHN_ERRST_FATAL_SHIFT        1u
#define VHN_ERRST_FATAL_MASK         (0x1u << VHN_ERRST_FATAL_SHIFT)
#define VHN_ERRST_OVERFLOW_SHIFT     2u
#define VHN_ERRST_OVERFLOW_MASK      (0x1u << VHN_ERRST_OVERFLOW_SHIFT)
#define VHN_ERRINFO_CODE_SHIFT       0u
#define VHN_ERRINFO_CODE_MASK        (0xfu << VHN_ERRINFO_CODE_SHIFT)
#define VHN_ERRINFO_PORT_SHIFT       8u
#define VHN_ERRINFO_PORT_MASK        (0x7u << VHN_ERRINFO_PORT_SHIFT)
#define VHN_ERRINFO_TID_SHIFT        16u
#define VHN_ERRINFO_TID_MASK         (0x7fu << VHN_ERRINFO_TID_SHIFT)
#define VHN_ERR_ADDR_HI_MASK         0xffu
#define VHN_ERR_CLEAR_MASK           0x1u
#define VHN_ERRCNT_ERRORS_SHIFT      0u
#define VHN_ERRCNT_ERRORS_MASK       (0xffffu << VHN_ERRCNT_ERRORS_SHIFT)
#define VHN_ERRCNT_CORRECTED_SHIFT   16u
#define VHN_ERRCNT_CORRECTED_MASK    (0xffffu << VHN_ERRCNT_CORRECTED_SHIFT)

/* ERR_CLASS0-4: a 16-bit count per error code, code c in register (c - 1) / 2 */
#define VHN_ERR_CLASS_REGS           5u
#define VHN_REG_ERR_CLASS(code)      (VHN_REG_ERR_CLASS_BASE + 4u * (((code) - 1u) / 2u))
#define VHN_ERR_CLASS_SHIFT(code)    (16u * (((code) - 1u) % 2u))
#define VHN_ERR_CLASS_MASK(code)     (0xffffu << VHN_ERR_CLASS_SHIFT(code))

/* TIMEOUT: tick every 2^(PRESCALE + 4) cycles, limits in ticks, 0 for none */
#define VHN_TIMEOUT_PRESCALE_SHIFT   0u
#define VHN_TIMEOUT_PRESCALE_MASK    (0xfu << VHN_TIMEOUT_PRESCALE_SHIFT)
#define VHN_TIMEOUT_PROBE_SHIFT      8u
#define VHN_TIMEOUT_PROBE_MASK       (0xfu << VHN_TIMEOUT_PROBE_SHIFT)
#define VHN_TIMEOUT_PULL_SHIFT       12u
#define VHN_TIMEOUT_PULL_MASK        (0xfu << VHN_TIMEOUT_PULL_SHIFT)
#define VHN_TIMEOUT_CREDIT_SHIFT     16u
#define VHN_TIMEOUT_CREDIT_MASK      (0xfu << VHN_TIMEOUT_CREDIT_SHIFT)
#define VHN_TIMEOUT_RESET            0x000fff04u
/* the flush-cache answer counts PROBE in units of 256 ticks */
#define VHN_TIMEOUT_FLUSH_TICKS      256u

/* error codes, in ERR_INFO.CODE */
#define VHN_ERR_NONE            0u
#define VHN_ERR_DECODE          1u
#define VHN_ERR_PF_CORRECTED    2u
#define VHN_ERR_PF_UNCORRECTED  3u
#define VHN_ERR_AXI             4u
#define VHN_ERR_POISON          5u
#define VHN_ERR_UNEXPECTED      6u
#define VHN_ERR_PROBE_TIMEOUT   7u
#define VHN_ERR_LINK_DOWN       8u
#define VHN_ERR_REFUSED         9u

/* PERF_CTRL */
#define VHN_PERF_CTRL_FREEZE_SHIFT  0u
#define VHN_PERF_CTRL_FREEZE_MASK   (0x1u << VHN_PERF_CTRL_FREEZE_SHIFT)
#define VHN_PERF_CTRL_CLEAR_SHIFT   1u
#define VHN_PERF_CTRL_CLEAR_MASK    (0x1u << VHN_PERF_CTRL_CLEAR_SHIFT)

/* performance counters of 48 bits: read PERF_LO(n), then PERF_HI(n) for bits 47:32 */
#define VHN_PERF_COUNT        21u
#define VHN_PERF_W            48u
#define VHN_REG_PERF_LO(n)    (VHN_REG_PERF_BASE + 8u * (n))
#define VHN_REG_PERF_HI(n)    (VHN_REG_PERF_BASE + 8u * (n) + 4u)
#define VHN_PERF_HI_MASK      0xffffu

#define VHN_PERF_RD_SHARED     0u
#define VHN_PERF_RD_EXCL       1u
#define VHN_PERF_UPGRADE       2u
#define VHN_PERF_WRITEBACK     3u
#define VHN_PERF_EVICT_CLEAN   4u
#define VHN_PERF_NC_READ       5u
#define VHN_PERF_NC_WRITE      6u
#define VHN_PERF_ATOMIC        7u
#define VHN_PERF_FLUSH_FENCE   8u
#define VHN_PERF_PRB_DIRECTED  9u
#define VHN_PERF_PRB_BCAST     10u
#define VHN_PERF_PF_HIT        11u
#define VHN_PERF_PF_MISS       12u
#define VHN_PERF_PF_EVICT      13u
#define VHN_PERF_SPEC_DROP     14u
#define VHN_PERF_AXI_READ      15u
#define VHN_PERF_AXI_WRITE     16u
#define VHN_PERF_WB_MERGE      17u
#define VHN_PERF_WB_FWD        18u
#define VHN_PERF_TRK_FULL      19u
#define VHN_PERF_REQ_STALL     20u

/* address map copies; bases and limits count 64 MiB blocks */
#define VHN_AMAP_RANGES          4u
#define VHN_AMAP_MMIO            2u
#define VHN_AMAP_COPY_BASE(c)    ((c) ? VHN_REG_AMAP1_BASE : VHN_REG_AMAP0_BASE)
#define VHN_AMAP_RANGE_STRIDE    0x010u
#define VHN_AMAP_RANGE_BASE_OFS  0x000u
#define VHN_AMAP_RANGE_LIMIT_OFS 0x004u
#define VHN_AMAP_RANGE_CTRL_OFS  0x008u
#define VHN_AMAP_RANGE_LOCAL_OFS 0x00cu
#define VHN_AMAP_MMIO_OFS        0x040u
#define VHN_AMAP_MMIO_STRIDE     0x008u
#define VHN_AMAP_MMIO_BASE_OFS   0x000u
#define VHN_AMAP_MMIO_LIMIT_OFS  0x004u

#define VHN_AMAP_RANGE_REG(c, r, ofs) \
  (VHN_AMAP_COPY_BASE(c) + VHN_AMAP_RANGE_STRIDE * (r) + (ofs))
#define VHN_AMAP_MMIO_REG(c, m, ofs) \
  (VHN_AMAP_COPY_BASE(c) + VHN_AMAP_MMIO_OFS + VHN_AMAP_MMIO_STRIDE * (m) + (ofs))

#define VHN_AMAP_BLOCK_LSB       26u
#define VHN_AMAP_BLOCK_W         20u
#define VHN_AMAP_BLOCK_MASK      0xfffffu
#define VHN_AMAP_LOCAL_BLOCK_W   10u
#define VHN_AMAP_LOCAL_MASK      0x3ffu

/* range CTRL */
#define VHN_AMAP_CTRL_EN_SHIFT     0u
#define VHN_AMAP_CTRL_EN_MASK      (0x1u << VHN_AMAP_CTRL_EN_SHIFT)
#define VHN_AMAP_CTRL_WAYS_SHIFT   1u
#define VHN_AMAP_CTRL_WAYS_MASK    (0x3u << VHN_AMAP_CTRL_WAYS_SHIFT)
#define VHN_AMAP_CTRL_GRAN_SHIFT   3u
#define VHN_AMAP_CTRL_GRAN_MASK    (0x7u << VHN_AMAP_CTRL_GRAN_SHIFT)
#define VHN_AMAP_CTRL_INDEX_SHIFT  6u
#define VHN_AMAP_CTRL_INDEX_MASK   (0x7u << VHN_AMAP_CTRL_INDEX_SHIFT)

/* MMIO BASE: enable in bit 31 */
#define VHN_AMAP_MMIO_EN_SHIFT     31u
#define VHN_AMAP_MMIO_EN_MASK      (0x1u << VHN_AMAP_MMIO_EN_SHIFT)

#endif /* VHN_REGS_H */
