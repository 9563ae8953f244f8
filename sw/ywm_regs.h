#ifndef YWM_REGS_H
#define YWM_REGS_H

#include <stddef.h>
#include <stdint.h>

/* REGISTER OFFSETS */
#define YWM_REG_ID                 0x000u
#define YWM_REG_VERSION            0x004u
#define YWM_REG_BUILD              0x008u
#define YWM_REG_QSTATUS            0x010u
#define YWM_REG_FREE               0x014u
#define YWM_REG_RETIRED(q)         (0x020u + 4u * (unsigned)(q))
#define YWM_REG_POINTERS(q)        (0x030u + 4u * (unsigned)(q))
#define YWM_REG_WDOG_LIMIT(q)      (0x040u + 4u * (unsigned)(q))
#define YWM_REG_HALT_CLEAR         0x050u
#define YWM_REG_IRQ_ENABLE         0x054u
#define YWM_REG_IRQ_STATUS         0x058u
#define YWM_REG_ERR_STATUS         0x060u
#define YWM_REG_ERR_DATA0          0x064u
#define YWM_REG_ERR_DATA1          0x068u
#define YWM_REG_ERR_DATA2          0x06Cu
#define YWM_REG_ERR_DATA3          0x070u
#define YWM_REG_ERR_POP            0x074u
#define YWM_REG_BAR_SELECT         0x080u
#define YWM_REG_BAR_STATUS         0x084u
#define YWM_REG_BAR_BYTES          0x088u
#define YWM_REG_BAR_PHASES         0x08Cu
#define YWM_REG_BAR_RELOAD         0x090u
#define YWM_REG_BAR_RELOAD_BYTES   0x094u

/* RESET AND FIXED VALUES */
#define YWM_ID_VALUE               0x59574D41u
#define YWM_VERSION_VALUE          0x00010000u
#define YWM_WDOG_LIMIT_RESET       0x00100000u
#define YWM_ERR_LOG_DEPTH          16u
#define YWM_QUEUE_DEPTH            32u
#define YWM_NUM_BARRIERS           32u
#define YWM_NUM_TENSOR_ENTRIES     8u
#define YWM_TMEM_CHUNKS            16384u

/* BUILD FIELDS */
#define YWM_BUILD_EN_SPARSE        (1u << 0)
#define YWM_BUILD_EN_FP4           (1u << 1)
#define YWM_BUILD_EN_FP8_OUT       (1u << 2)
#define YWM_BUILD_ROWS_SHIFT       8u
#define YWM_BUILD_ROWS_MASK        0x00000F00u
#define YWM_BUILD_COLS_SHIFT       12u
#define YWM_BUILD_COLS_MASK        0x0000F000u

/* QUEUE STATUS FIELDS */
#define YWM_QSTATUS_HALTED(q)      (1u << (8u * (unsigned)(q)))
#define YWM_QSTATUS_EMPTY(q)       (1u << (8u * (unsigned)(q) + 1u))
#define YWM_QSTATUS_WAITING(q)     (1u << (8u * (unsigned)(q) + 2u))
#define YWM_FREE_SHIFT(q)          (8u * (unsigned)(q))
#define YWM_FREE_MASK              0x3Fu

#define YWM_POINTERS_DISPATCH_SHIFT  0u
#define YWM_POINTERS_DISPATCH_MASK   0x0000001Fu
#define YWM_POINTERS_RETIRE_SHIFT    8u
#define YWM_POINTERS_RETIRE_MASK     0x00001F00u
#define YWM_POINTERS_OCCUPANCY_SHIFT 16u
#define YWM_POINTERS_OCCUPANCY_MASK  0x003F0000u

/* INTERRUPT BITS */
#define YWM_IRQ_ERROR              (1u << 0)
#define YWM_IRQ_RETIRE(q)          (1u << (1u + (unsigned)(q)))
#define YWM_IRQ_EMPTY(q)           (1u << (4u + (unsigned)(q)))

/* ERROR LOG FIELDS */
#define YWM_ERR_STATUS_ENTRIES_MASK    0x0000001Fu
#define YWM_ERR_STATUS_OVERFLOW_SHIFT  16u
#define YWM_ERR_STATUS_OVERFLOW_MASK   0xFFFF0000u
#define YWM_ERR_DATA0_QUEUE_SHIFT      0u
#define YWM_ERR_DATA0_QUEUE_MASK       0x00000003u
#define YWM_ERR_DATA0_OPCODE_SHIFT     4u
#define YWM_ERR_DATA0_OPCODE_MASK      0x000000F0u
#define YWM_ERR_DATA0_CODE_SHIFT       8u
#define YWM_ERR_DATA0_CODE_MASK        0x00001F00u
#define YWM_ERR_DATA3_DETAIL_HI_MASK   0x000000FFu
#define YWM_ERR_SPARSE_ROW_SHIFT       16u  /* ERR_DATA2 of ERR_SPARSE_IDX */
#define YWM_ERR_SPARSE_ROW_MASK        0x003F0000u
#define YWM_ERR_SPARSE_GROUP_SHIFT     0u
#define YWM_ERR_SPARSE_GROUP_MASK      0x0000FFFFu

/* BARRIER STATUS FIELDS */
#define YWM_BAR_STATUS_PHASE           (1u << 0)
#define YWM_BAR_STATUS_INITIALIZED     (1u << 1)
#define YWM_BAR_STATUS_ARRIVALS_SHIFT  16u
#define YWM_BAR_STATUS_ARRIVALS_MASK   0xFFFF0000u
#define YWM_BAR_RELOAD_ARRIVALS_MASK   0x0000FFFFu

/* OPCODES */
enum ywm_opcode {
  YWM_OP_NOP = 0,
  YWM_OP_LOAD = 1,
  YWM_OP_TENSOR = 2,
  YWM_OP_MMA = 3,
  YWM_OP_STORE = 4,
  YWM_OP_STORE_ACC = 5,
  YWM_OP_BARRIER_INIT = 6
};

/* QUEUES */
enum ywm_queue {
  YWM_Q_LOAD = 0,
  YWM_Q_MMA = 1,
  YWM_Q_STORE = 2,
  YWM_Q_RSVD = 3
};

/* OPERAND FORMATS */
enum ywm_fmt {
  YWM_FMT_FP16 = 0,
  YWM_FMT_BF16 = 1,
  YWM_FMT_TF32 = 2,
  YWM_FMT_E4M3 = 3,
  YWM_FMT_E5M2 = 4,
  YWM_FMT_INT8 = 5,
  YWM_FMT_FP4 = 6
};

/* EPILOGUE OUTPUT FORMATS */
enum ywm_out_fmt {
  YWM_OUT_RAW = 0,
  YWM_OUT_FP32 = 1,
  YWM_OUT_FP16 = 2,
  YWM_OUT_BF16 = 3,
  YWM_OUT_E4M3 = 4,
  YWM_OUT_E5M2 = 5
};

/* SWIZZLE MODES */
enum ywm_swizzle {
  YWM_SWZ_NONE = 0,
  YWM_SWZ_2 = 1,
  YWM_SWZ_4 = 2,
  YWM_SWZ_8 = 3,
  YWM_SWZ_16 = 4,
  YWM_SWZ_32 = 5,
  YWM_SWZ_64 = 6
};

/* ELEMENT SIZES */
enum ywm_esize {
  YWM_ESZ_1 = 0,
  YWM_ESZ_2 = 1,
  YWM_ESZ_4 = 2
};

/* ERROR CODES */
enum ywm_err {
  YWM_ERR_NONE = 0,
  YWM_ERR_OPCODE = 1,
  YWM_ERR_QUEUE = 2,
  YWM_ERR_ALIGN = 3,
  YWM_ERR_TMEM_RANGE = 4,
  YWM_ERR_FORMAT = 5,
  YWM_ERR_SHAPE = 6,
  YWM_ERR_FEATURE = 7,
  YWM_ERR_BOX = 8,
  YWM_ERR_BAR_INIT = 9,
  YWM_ERR_AXI_SLVERR = 10,
  YWM_ERR_AXI_DECERR = 11,
  YWM_ERR_SPARSE_IDX = 12,
  YWM_ERR_BAR_UNINIT = 13,
  YWM_ERR_BAR_COUNT = 14,
  YWM_ERR_BAR_BYTES = 15,
  YWM_ERR_WATCHDOG = 16,
  YWM_ERR_CANCELLED = 17
};

/* COMMAND LAYOUT */
/* Positions are command bits. Word w of a command holds bits 32w+31:32w. */
#define YWM_CMD_WORDS              8u

#define YWM_CMD_OPCODE_LSB         0u
#define YWM_CMD_QSEL_LSB           4u
#define YWM_CMD_IRQ_LSB            6u
#define YWM_CMD_WAIT_EN_LSB        7u
#define YWM_CMD_WAIT_BAR_LSB       8u
#define YWM_CMD_WAIT_PARITY_LSB    13u
#define YWM_CMD_ARRIVE_EN_LSB      14u
#define YWM_CMD_ARRIVE_BAR_LSB     15u

#define YWM_TMEM_BASE_OFFSET       0u   /* within a tmem descriptor */
#define YWM_TMEM_STRIDE_OFFSET     14u
#define YWM_TMEM_SWIZZLE_OFFSET    28u
#define YWM_TMEM_DESC_WIDTH        31u

#define YWM_TENSOR_INDEX_LSB       32u
#define YWM_TENSOR_ESIZE_LSB       35u
#define YWM_TENSOR_BASE_LSB        40u
#define YWM_TENSOR_EXTENT_LSB(d)   (76u + 20u * (unsigned)(d))
#define YWM_TENSOR_STRIDE_LSB(d)   (156u + 32u * ((unsigned)(d) - 1u))  /* d = 1 to 3 */

#define YWM_COPY_TENSOR_LSB        32u
#define YWM_COPY_BOX_START_LSB(d)  (35u + 21u * (unsigned)(d))
#define YWM_COPY_BOX_SIZE_LSB(d)   (119u + 12u * (unsigned)(d))
#define YWM_COPY_TMEM_LSB          167u

#define YWM_MMA_A_FMT_LSB          32u
#define YWM_MMA_B_FMT_LSB          35u
#define YWM_MMA_K_LSB              38u
#define YWM_MMA_N_BLOCKS_M1_LSB    54u
#define YWM_MMA_COL_BLOCK_LSB      59u
#define YWM_MMA_TILE_LSB           64u
#define YWM_MMA_C_ZERO_LSB         65u
#define YWM_MMA_SPARSE_LSB         66u
#define YWM_MMA_A_LSB              67u
#define YWM_MMA_B_LSB              98u
#define YWM_MMA_META_LSB           129u
#define YWM_MMA_SCALE_A_LSB        160u
#define YWM_MMA_SCALE_B_LSB        191u

#define YWM_SACC_TENSOR_LSB        32u
#define YWM_SACC_BOX_START_LSB(d)  (35u + 21u * (unsigned)(d))
#define YWM_SACC_TILE_LSB          119u
#define YWM_SACC_COL_BLOCK_LSB     120u
#define YWM_SACC_N_BLOCKS_M1_LSB   125u
#define YWM_SACC_OUT_FMT_LSB       130u
#define YWM_SACC_RELU_LSB          133u
#define YWM_SACC_SCALE_EN_LSB      134u
#define YWM_SACC_BIAS_EN_LSB       135u
#define YWM_SACC_SCALE_BASE_LSB    136u
#define YWM_SACC_BIAS_BASE_LSB     150u
#define YWM_SACC_AMAX_EN_LSB       164u
#define YWM_SACC_AMAX_TENSOR_LSB   165u
#define YWM_SACC_AMAX_START_LSB(d) (168u + 21u * (unsigned)(d))
#define YWM_SACC_ACC_INT_LSB       252u

#define YWM_BINIT_BAR_LSB          32u
#define YWM_BINIT_ARRIVALS_LSB     37u
#define YWM_BINIT_BYTES_LSB        53u

/* COMMAND FIELDS */
typedef struct {
  unsigned irq;          /* set IRQ_STATUS retire bit on retirement */
  unsigned wait_en;
  unsigned wait_bar;
  unsigned wait_parity;
  unsigned arrive_en;
  unsigned arrive_bar;
} ywm_sync_t;

typedef struct {
  uint32_t base;         /* chunk address */
  uint32_t stride;       /* chunks between rows */
  unsigned swizzle;
} ywm_tmem_desc_t;

typedef struct {
  unsigned index;
  unsigned esize;
  uint64_t base;         /* 16-byte units */
  uint32_t extent[4];    /* elements */
  uint32_t stride[4];    /* 16-byte units, stride[0] unused */
} ywm_tensor_t;

typedef struct {
  unsigned tensor;
  int32_t box_start[4];
  uint32_t box_size[4];
  ywm_tmem_desc_t tmem;
} ywm_copy_t;

typedef struct {
  unsigned a_fmt;
  unsigned b_fmt;
  uint32_t k;
  unsigned n_blocks_m1;  /* N / 8 - 1 */
  unsigned col_block;    /* first column / 8 */
  unsigned tile;
  unsigned c_zero;
  unsigned sparse;
  ywm_tmem_desc_t a;
  ywm_tmem_desc_t b;
  ywm_tmem_desc_t meta;
  ywm_tmem_desc_t scale_a;
  ywm_tmem_desc_t scale_b;
} ywm_mma_t;

typedef struct {
  unsigned tensor;
  int32_t box_start[4];
  unsigned tile;
  unsigned col_block;
  unsigned n_blocks_m1;
  unsigned out_fmt;
  unsigned relu;
  unsigned scale_en;
  unsigned bias_en;
  uint32_t scale_base;
  uint32_t bias_base;
  unsigned amax_en;
  unsigned amax_tensor;
  unsigned acc_int;
  int32_t amax_start[4];
} ywm_store_acc_t;

/* PACKING HELPERS */
static inline void ywm_cmd_put(uint32_t cmd[8], unsigned lsb, unsigned width, uint64_t value)
{
  unsigned bit;

  for (bit = 0u; bit < width; bit++) {
    if ((value >> bit) & 1u) {
      cmd[(lsb + bit) / 32u] |= (uint32_t)1u << ((lsb + bit) % 32u);
    }
  }
}

static inline void ywm_cmd_put_tmem(uint32_t cmd[8], unsigned lsb, const ywm_tmem_desc_t *desc)
{
  ywm_cmd_put(cmd, lsb + YWM_TMEM_BASE_OFFSET, 14u, desc->base);
  ywm_cmd_put(cmd, lsb + YWM_TMEM_STRIDE_OFFSET, 14u, desc->stride);
  ywm_cmd_put(cmd, lsb + YWM_TMEM_SWIZZLE_OFFSET, 3u, desc->swizzle);
}

/* Clears the command and writes its header. sync may be NULL. */
static inline void ywm_cmd_header(uint32_t cmd[8], unsigned opcode, unsigned qsel,
                                  const ywm_sync_t *sync)
{
  unsigned word;

  for (word = 0u; word < YWM_CMD_WORDS; word++) {
    cmd[word] = 0u;
  }

  ywm_cmd_put(cmd, YWM_CMD_OPCODE_LSB, 4u, opcode);
  ywm_cmd_put(cmd, YWM_CMD_QSEL_LSB, 2u, qsel);
  if (sync != NULL) {
    ywm_cmd_put(cmd, YWM_CMD_IRQ_LSB, 1u, sync->irq);
    ywm_cmd_put(cmd, YWM_CMD_WAIT_EN_LSB, 1u, sync->wait_en);
    ywm_cmd_put(cmd, YWM_CMD_WAIT_BAR_LSB, 5u, sync->wait_bar);
    ywm_cmd_put(cmd, YWM_CMD_WAIT_PARITY_LSB, 1u, sync->wait_parity);
    ywm_cmd_put(cmd, YWM_CMD_ARRIVE_EN_LSB, 1u, sync->arrive_en);
    ywm_cmd_put(cmd, YWM_CMD_ARRIVE_BAR_LSB, 5u, sync->arrive_bar);
  }
}

/* COMMANDS */
static inline void ywm_pack_nop(uint32_t cmd[8], unsigned qsel, const ywm_sync_t *sync)
{
  ywm_cmd_header(cmd, YWM_OP_NOP, qsel, sync);
}

/* qsel is YWM_Q_LOAD or YWM_Q_STORE and selects the table written. */
static inline void ywm_pack_tensor(uint32_t cmd[8], unsigned qsel, const ywm_sync_t *sync,
                                   const ywm_tensor_t *tensor)
{
  unsigned dim;

  ywm_cmd_header(cmd, YWM_OP_TENSOR, qsel, sync);
  ywm_cmd_put(cmd, YWM_TENSOR_INDEX_LSB, 3u, tensor->index);
  ywm_cmd_put(cmd, YWM_TENSOR_ESIZE_LSB, 2u, tensor->esize);
  ywm_cmd_put(cmd, YWM_TENSOR_BASE_LSB, 36u, tensor->base);
  for (dim = 0u; dim < 4u; dim++) {
    ywm_cmd_put(cmd, YWM_TENSOR_EXTENT_LSB(dim), 20u, tensor->extent[dim]);
  }
  for (dim = 1u; dim < 4u; dim++) {
    ywm_cmd_put(cmd, YWM_TENSOR_STRIDE_LSB(dim), 32u, tensor->stride[dim]);
  }
}

static inline void ywm_pack_copy(uint32_t cmd[8], unsigned opcode, const ywm_sync_t *sync,
                                 const ywm_copy_t *copy)
{
  unsigned dim;

  ywm_cmd_header(cmd, opcode, opcode == YWM_OP_LOAD ? YWM_Q_LOAD : YWM_Q_STORE, sync);
  ywm_cmd_put(cmd, YWM_COPY_TENSOR_LSB, 3u, copy->tensor);
  for (dim = 0u; dim < 4u; dim++) {
    ywm_cmd_put(cmd, YWM_COPY_BOX_START_LSB(dim), 21u, (uint32_t)copy->box_start[dim]);
    ywm_cmd_put(cmd, YWM_COPY_BOX_SIZE_LSB(dim), 12u, copy->box_size[dim]);
  }
  ywm_cmd_put_tmem(cmd, YWM_COPY_TMEM_LSB, &copy->tmem);
}

static inline void ywm_pack_load(uint32_t cmd[8], const ywm_sync_t *sync, const ywm_copy_t *copy)
{
  ywm_pack_copy(cmd, YWM_OP_LOAD, sync, copy);
}

static inline void ywm_pack_store(uint32_t cmd[8], const ywm_sync_t *sync, const ywm_copy_t *copy)
{
  ywm_pack_copy(cmd, YWM_OP_STORE, sync, copy);
}

static inline void ywm_pack_mma(uint32_t cmd[8], const ywm_sync_t *sync, const ywm_mma_t *mma)
{
  ywm_cmd_header(cmd, YWM_OP_MMA, YWM_Q_MMA, sync);
  ywm_cmd_put(cmd, YWM_MMA_A_FMT_LSB, 3u, mma->a_fmt);
  ywm_cmd_put(cmd, YWM_MMA_B_FMT_LSB, 3u, mma->b_fmt);
  ywm_cmd_put(cmd, YWM_MMA_K_LSB, 16u, mma->k);
  ywm_cmd_put(cmd, YWM_MMA_N_BLOCKS_M1_LSB, 5u, mma->n_blocks_m1);
  ywm_cmd_put(cmd, YWM_MMA_COL_BLOCK_LSB, 5u, mma->col_block);
  ywm_cmd_put(cmd, YWM_MMA_TILE_LSB, 1u, mma->tile);
  ywm_cmd_put(cmd, YWM_MMA_C_ZERO_LSB, 1u, mma->c_zero);
  ywm_cmd_put(cmd, YWM_MMA_SPARSE_LSB, 1u, mma->sparse);
  ywm_cmd_put_tmem(cmd, YWM_MMA_A_LSB, &mma->a);
  ywm_cmd_put_tmem(cmd, YWM_MMA_B_LSB, &mma->b);
  ywm_cmd_put_tmem(cmd, YWM_MMA_META_LSB, &mma->meta);
  ywm_cmd_put_tmem(cmd, YWM_MMA_SCALE_A_LSB, &mma->scale_a);
  ywm_cmd_put_tmem(cmd, YWM_MMA_SCALE_B_LSB, &mma->scale_b);
}

static inline void ywm_pack_store_acc(uint32_t cmd[8], const ywm_sync_t *sync,
                                      const ywm_store_acc_t *store)
{
  unsigned dim;

  ywm_cmd_header(cmd, YWM_OP_STORE_ACC, YWM_Q_STORE, sync);
  ywm_cmd_put(cmd, YWM_SACC_TENSOR_LSB, 3u, store->tensor);
  for (dim = 0u; dim < 4u; dim++) {
    ywm_cmd_put(cmd, YWM_SACC_BOX_START_LSB(dim), 21u, (uint32_t)store->box_start[dim]);
    ywm_cmd_put(cmd, YWM_SACC_AMAX_START_LSB(dim), 21u, (uint32_t)store->amax_start[dim]);
  }
  ywm_cmd_put(cmd, YWM_SACC_TILE_LSB, 1u, store->tile);
  ywm_cmd_put(cmd, YWM_SACC_COL_BLOCK_LSB, 5u, store->col_block);
  ywm_cmd_put(cmd, YWM_SACC_N_BLOCKS_M1_LSB, 5u, store->n_blocks_m1);
  ywm_cmd_put(cmd, YWM_SACC_OUT_FMT_LSB, 3u, store->out_fmt);
  ywm_cmd_put(cmd, YWM_SACC_RELU_LSB, 1u, store->relu);
  ywm_cmd_put(cmd, YWM_SACC_SCALE_EN_LSB, 1u, store->scale_en);
  ywm_cmd_put(cmd, YWM_SACC_BIAS_EN_LSB, 1u, store->bias_en);
  ywm_cmd_put(cmd, YWM_SACC_SCALE_BASE_LSB, 14u, store->scale_base);
  ywm_cmd_put(cmd, YWM_SACC_BIAS_BASE_LSB, 14u, store->bias_base);
  ywm_cmd_put(cmd, YWM_SACC_AMAX_EN_LSB, 1u, store->amax_en);
  ywm_cmd_put(cmd, YWM_SACC_AMAX_TENSOR_LSB, 3u, store->amax_tensor);
  ywm_cmd_put(cmd, YWM_SACC_ACC_INT_LSB, 1u, store->acc_int);
}

static inline void ywm_pack_barrier_init(uint32_t cmd[8], unsigned qsel, const ywm_sync_t *sync,
                                         unsigned bar, uint32_t arrivals, uint32_t bytes)
{
  ywm_cmd_header(cmd, YWM_OP_BARRIER_INIT, qsel, sync);
  ywm_cmd_put(cmd, YWM_BINIT_BAR_LSB, 5u, bar);
  ywm_cmd_put(cmd, YWM_BINIT_ARRIVALS_LSB, 16u, arrivals);
  ywm_cmd_put(cmd, YWM_BINIT_BYTES_LSB, 32u, bytes);
}

#endif /* YWM_REGS_H */
