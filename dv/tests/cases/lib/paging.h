#ifndef CFE_PAGING_H
#define CFE_PAGING_H

#define PTE_V 0x01
#define PTE_R 0x02
#define PTE_W 0x04
#define PTE_X 0x08
#define PTE_U 0x10
#define PTE_G 0x20
#define PTE_A 0x40
#define PTE_D 0x80

#define MSTATUS_MPP 0x1800
#define MSTATUS_MPP_S 0x0800

/* One page-table entry, placed by table number and index in the page-table section */
.macro PTE table, index, pa, flags
  .org \table * 0x1000 + \index * 8
  .dword ((\pa >> 12) << 10) | \flags
.endm

/* Translation on, and the next mret enters S mode at entry */
.macro ENTER_S satp, entry
  li t0, \satp
  csrw satp, t0
  sfence.vma
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPP_S
  csrs mstatus, t0
  la t0, \entry
  csrw mepc, t0
.endm

#endif
