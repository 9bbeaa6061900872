/* Niteroi-VDEC registers and ring entries */
#ifndef NTV_REGS_H
#define NTV_REGS_H

#include <stdint.h>

/* Register offsets */
#define NTV_REG_ID 0x000u
#define NTV_REG_VERSION 0x004u
#define NTV_REG_CTRL 0x008u
#define NTV_REG_STATUS 0x00Cu
#define NTV_REG_CMD_BASE_LO 0x010u
#define NTV_REG_CMD_BASE_HI 0x014u
#define NTV_REG_CMD_SIZE 0x018u
#define NTV_REG_CMD_TAIL 0x01Cu
#define NTV_REG_CMD_HEAD 0x020u
#define NTV_REG_CPL_BASE_LO 0x030u
#define NTV_REG_CPL_BASE_HI 0x034u
#define NTV_REG_CPL_SIZE 0x038u
#define NTV_REG_CPL_TAIL 0x03Cu
#define NTV_REG_CPL_HEAD 0x040u
#define NTV_REG_IRQ_STATUS 0x050u
#define NTV_REG_IRQ_ENABLE 0x054u
#define NTV_REG_FATAL_INFO 0x058u

/* Identification */
#define NTV_ID_VALUE 0x4E545644u
#define NTV_VERSION_VALUE 0x00010000u

/* CTRL */
#define NTV_CTRL_ENABLE (1u << 0)

/* STATUS */
#define NTV_STATUS_IDLE (1u << 0)
#define NTV_STATUS_FATAL (1u << 1)

/* Ring base and size */
#define NTV_BASE_LO_MASK 0xFFFFFFC0u
#define NTV_BASE_HI_MASK 0x000000FFu
#define NTV_RING_MIN_ENTRIES 2u
#define NTV_RING_MAX_ENTRIES 65536u

/* IRQ_STATUS and IRQ_ENABLE */
#define NTV_IRQ_CPL (1u << 0)
#define NTV_IRQ_FATAL (1u << 1)
#define NTV_IRQ_IDLE (1u << 2)

/* FATAL_INFO */
#define NTV_FATAL_CAUSE_MASK 0xFu
enum ntv_fatal_cause {
  NTV_FATAL_NONE = 0,
  NTV_FATAL_CMD_READ = 1,
  NTV_FATAL_CPL_WRITE = 2,
  NTV_FATAL_WRITE_GUARD = 3
};

/* Command ring entry, 64 bytes, little-endian */
enum ntv_opcode {
  NTV_OP_OPEN = 1,
  NTV_OP_DECODE = 2,
  NTV_OP_FLUSH = 3,
  NTV_OP_CLOSE = 4
};

struct ntv_cmd_entry {
  uint8_t opcode;
  uint8_t ctx;
  uint16_t reserved0;
  uint32_t tag;
  uint64_t addr0; /* OPEN DPB base, DECODE bitstream address */
  uint64_t addr1; /* OPEN intermediate buffer base */
  uint32_t len0;  /* OPEN slots, DECODE length in bytes */
  uint32_t len1;  /* OPEN slot size in bytes */
  uint32_t len2;  /* OPEN intermediate buffer length in bytes */
  uint8_t reserved[28];
};

/* Completion ring entry, 32 bytes */
enum ntv_cpl_kind {
  NTV_CPL_PIC = 1,
  NTV_CPL_DONE = 2
};

enum ntv_status {
  NTV_ST_OK = 0,
  NTV_ST_CONCEALED = 1,
  NTV_ST_BUS_ERROR = 2,
  NTV_ST_TIMEOUT = 3,
  NTV_ST_ABORTED = 4,
  NTV_ST_UNSUPPORTED = 5,
  NTV_ST_BAD_COMMAND = 6
};

enum ntv_pic_struct {
  NTV_PS_FRAME = 0,
  NTV_PS_TOP = 1,
  NTV_PS_BOTTOM = 2,
  NTV_PS_PAIR = 3,
  NTV_PS_MBAFF = 4
};

struct ntv_cpl_entry {
  uint8_t kind;
  uint8_t ctx;
  uint8_t code;  /* PIC structure or DONE status */
  uint8_t slot;  /* PIC only */
  uint32_t tag;
  uint32_t word2; /* PIC POC (signed), DONE slices */
  uint32_t word3; /* PIC errmb, DONE bad slices */
  uint8_t reserved[16];
};

/* OPEN limits */
#define NTV_NUM_CTX 16u
#define NTV_MIN_SLOTS 3u
#define NTV_MAX_SLOTS 32u
#define NTV_ADDR_BITS 40u
#define NTV_BUFFER_ALIGN 64u
#define NTV_IBUF_MIN_BYTES 0x50000u

/* Intermediate buffer */
#define NTV_IBUF_SPS_OFFSET 0x00000u
#define NTV_IBUF_PPS_OFFSET 0x10000u
#define NTV_IBUF_HEADER_OFFSET 0x30000u
#define NTV_IBUF_RING_OFFSET 0x40000u
#define NTV_SPS_REC_BYTES 2048u
#define NTV_PPS_REC_BYTES 512u

/* DPB slot */
#define NTV_PAGE_BYTES 2048u
#define NTV_PAGE_LUMA_OFFSET 0u
#define NTV_PAGE_CHROMA_OFFSET 1024u
#define NTV_PAGE_MOTION_OFFSET 1536u
#define NTV_MOTION_MB_BYTES 128u
#define NTV_BLOCK_BYTES 64u
#define NTV_DESC_BYTES 64u

enum ntv_emap {
  NTV_EMAP_DECODED = 0,
  NTV_EMAP_CONCEALED = 1,
  NTV_EMAP_SUBSTITUTED = 2,
  NTV_EMAP_ERROR_REF = 3
};

struct ntv_pic_desc {
  uint8_t reserved0[8];
  uint16_t serial;
  uint8_t structure;
  uint8_t chroma_format;
  uint16_t width;
  uint16_t height;
  uint16_t crop_left;
  uint16_t crop_right;
  uint16_t crop_top;
  uint16_t crop_bottom;
  int32_t poc;
  uint32_t errmb;
  uint8_t reserved1[32];
};

/* Page and error map placement for a frame of width_mbs x height_mbs */
static inline uint32_t ntv_slot_pages(uint32_t width_mbs, uint32_t height_mbs)
{
  return ((width_mbs + 1u) / 2u) * ((height_mbs + 1u) / 2u);
}

static inline uint32_t ntv_slot_emap_offset(uint32_t width_mbs, uint32_t height_mbs)
{
  return ntv_slot_pages(width_mbs, height_mbs) * NTV_PAGE_BYTES;
}

static inline uint32_t ntv_slot_desc_offset(uint32_t width_mbs, uint32_t height_mbs)
{
  uint32_t end = ntv_slot_emap_offset(width_mbs, height_mbs) + width_mbs * height_mbs;
  return (end + NTV_DESC_BYTES - 1u) & ~(NTV_DESC_BYTES - 1u);
}

#endif
