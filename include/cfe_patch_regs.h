#ifndef CFE_PATCH_REGS_H
#define CFE_PATCH_REGS_H

#include <stdint.h>

/* Register offsets */
#define CFE_PATCH_ID              0x000u
#define CFE_PATCH_STATUS          0x004u
#define CFE_PATCH_COMMIT          0x008u
#define CFE_PATCH_RAM_ADDR        0x010u
#define CFE_PATCH_RAM_DATA_LO     0x014u
#define CFE_PATCH_RAM_DATA_HI     0x018u
#define CFE_PATCH_CAM_ADDR(i)     (0x100u + 8u * (uint32_t)(i))
#define CFE_PATCH_CAM_MAP(i)      (0x104u + 8u * (uint32_t)(i))
#define CFE_PATCH_ENC_VALUE(i)    (0x200u + 16u * (uint32_t)(i))
#define CFE_PATCH_ENC_MASK(i)     (0x204u + 16u * (uint32_t)(i))
#define CFE_PATCH_ENC_ENTRY(i)    (0x208u + 16u * (uint32_t)(i))

/* Sizes */
#define CFE_PATCH_RAM_WORDS       512u
#define CFE_PATCH_CAM_ENTRIES     32u
#define CFE_PATCH_ENC_ENTRIES     8u
#define CFE_UCODE_PATCH_BASE      0x800u

/* ID */
#define CFE_PATCH_ID_VALUE        0xCFE10001u

/* STATUS */
#define CFE_PATCH_STATUS_PENDING  (1u << 0)
#define CFE_PATCH_STATUS_GEN_SHIFT 8u
#define CFE_PATCH_STATUS_GEN_MASK (0xFFu << CFE_PATCH_STATUS_GEN_SHIFT)

/* COMMIT */
#define CFE_PATCH_COMMIT_GO       (1u << 0)

/* RAM_ADDR */
#define CFE_PATCH_RAM_ADDR_MASK   0x1FFu

/* CAM_ADDR */
#define CFE_PATCH_CAM_VALID       (1u << 31)
#define CFE_PATCH_CAM_DETOUR      (1u << 30)
#define CFE_PATCH_CAM_LENGTH_SHIFT 28u
#define CFE_PATCH_CAM_LENGTH_MASK (0x3u << CFE_PATCH_CAM_LENGTH_SHIFT)
#define CFE_PATCH_CAM_RETURN_SHIFT 16u
#define CFE_PATCH_CAM_RETURN_MASK (0xFFFu << CFE_PATCH_CAM_RETURN_SHIFT)
#define CFE_PATCH_CAM_ADDR_MASK   0xFFFu

/* CAM_MAP */
#define CFE_PATCH_CAM_TARGET_SHIFT 16u
#define CFE_PATCH_CAM_TARGET_MASK (0x1FFu << CFE_PATCH_CAM_TARGET_SHIFT)
#define CFE_PATCH_CAM_MASK_MASK   0xFFFu

/* ENC_ENTRY */
#define CFE_PATCH_ENC_VALID       (1u << 31)
#define CFE_PATCH_ENC_ENTRY_MASK  0xFFFu

/* Field builders */
#define CFE_PATCH_CAM_ADDR_VAL(addr) \
  (CFE_PATCH_CAM_VALID | ((uint32_t)(addr) & CFE_PATCH_CAM_ADDR_MASK))
#define CFE_PATCH_CAM_DETOUR_VAL(addr, words, ret)                            \
  (CFE_PATCH_CAM_ADDR_VAL(addr) | CFE_PATCH_CAM_DETOUR |                      \
   ((((uint32_t)(words) - 1u) << CFE_PATCH_CAM_LENGTH_SHIFT) &                \
    CFE_PATCH_CAM_LENGTH_MASK) |                                              \
   (((uint32_t)(ret) << CFE_PATCH_CAM_RETURN_SHIFT) & CFE_PATCH_CAM_RETURN_MASK))
#define CFE_PATCH_CAM_MAP_VAL(target, mask)                                   \
  ((((uint32_t)(target) << CFE_PATCH_CAM_TARGET_SHIFT) &                      \
    CFE_PATCH_CAM_TARGET_MASK) |                                              \
   ((uint32_t)(mask) & CFE_PATCH_CAM_MASK_MASK))

#endif
