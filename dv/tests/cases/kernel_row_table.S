#include "ooe_test.h"

// A table of 64 row pointers to rows of 80 longs placed 640 bytes apart in a
// 40 KiB pool, more than the L1 holds, summed column by column. Every element
// load takes its base from a row-pointer load, and within a column its
// address steps by the row size. The loops are gcc -O2 output for
//   void table_init(long **rows, long *pool, long nrows, long ncols)
//   { for (long r = 0; r < nrows; r++) { rows[r] = pool + r * ncols;
//       for (long c = 0; c < ncols; c++) rows[r][c] = r * 3 + c; } }
//   void table_columns(long **rows, long *sums, long nrows, long ncols)
//   { for (long c = 0; c < ncols; c++) { long s = 0;
//       for (long r = 0; r < nrows; r++) s += rows[r][c];
//       sums[c] = s; } }
#define ROWS 64
#define COLUMNS 80

// expected sums: all columns, and the last one
#define SUM_COLUMNS 686080
#define SUM_LAST 11104

  .text
  .globl ooe_main
ooe_main:
  addi sp, sp, -16
  sd ra, 8(sp)

  li TESTNUM, 1
  la a0, rows
  la a1, pool
  li a2, ROWS
  li a3, COLUMNS
  call table_init

  li TESTNUM, 2
  la a0, rows
  la a1, sums
  li a2, ROWS
  li a3, COLUMNS
  call table_columns

  li TESTNUM, 3
  la t0, sums
  li t1, COLUMNS
  li a0, 0
1:
  ld t2, 0(t0)
  add a0, a0, t2
  addi t0, t0, 8
  addi t1, t1, -1
  bnez t1, 1b
  OOE_CHECK(a0, SUM_COLUMNS)
  li TESTNUM, 4
  ld t2, -8(t0)
  OOE_CHECK(t2, SUM_LAST)

  ld ra, 8(sp)
  addi sp, sp, 16
  ret

table_init:
  ble a2, zero, 3f
  sh3add a7, a2, a0
  slli t1, a3, 3
  mv a2, a3
  li a6, 0
2:
  sd a1, 0(a0)
  bgt a3, zero, 5f
  addi a0, a0, 8
  add a1, a1, t1
  addi a6, a6, 3
  addi a2, a2, 3
  bne a0, a7, 2b
3:
  ret
4:
  addi a0, a0, 8
  add a1, a1, t1
  addi a6, a6, 3
  addi a2, a2, 3
  beq a0, a7, 3b
  sd a1, 0(a0)
5:
  mv a4, a1
  mv a5, a6
6:
  sd a5, 0(a4)
  addi a5, a5, 1
  addi a4, a4, 8
  bne a2, a5, 6b
  j 4b

table_columns:
  ble a3, zero, 8f
  slli t1, a3, 3
  sh3add a7, a2, a0
  li a6, 0
7:
  add a5, a1, a6
  bgt a2, zero, 10f
  sd zero, 0(a5)
  addi a6, a6, 8
  bne t1, a6, 7b
8:
  ret
9:
  add a5, a1, a6
  sd a3, 0(a5)
  addi a6, a6, 8
  beq t1, a6, 8b
10:
  mv a5, a0
  li a3, 0
11:
  ld a4, 0(a5)
  addi a5, a5, 8
  add a4, a4, a6
  ld a4, 0(a4)
  add a3, a3, a4
  bne a7, a5, 11b
  j 9b

  .bss
  .align 12
pool:
  .fill ROWS * COLUMNS, 8, 0
rows:
  .fill ROWS, 8, 0
sums:
  .fill COLUMNS, 8, 0
