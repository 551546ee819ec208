#include "ooe_test.h"

// A buffer of 1,024 packed records of 24 bytes (24 KiB), each found by adding
// the length field of the one before, walked four times. The length load
// feeds the next record's address. The loops are gcc -O2 output for
//   struct record { unsigned short len, type; unsigned int stamp; int value, flags; long pad; };
//   void records_init(struct record *q, long n)
//   { for (long i = 0; i < n; i++) { q[i].len = sizeof(struct record); q[i].type = i & 7;
//       q[i].stamp = i; q[i].value = (int)(i * 5) - 1000; q[i].flags = 0; q[i].pad = 0; } }
//   long records_walk(const unsigned char *p, const unsigned char *end)
//   { long s = 0; while (p < end) { const struct record *q = (const void *)p;
//       s += q->value; p += q->len; } return s; }
#define RECORDS 1024
#define RECORD_BYTES 24
#define WALKS 4

// expected sum
#define SUM_WALKS 6379520

  .text
  .globl ooe_main
ooe_main:
  addi sp, sp, -32
  sd ra, 24(sp)
  sd s0, 16(sp)
  sd s1, 8(sp)

  li TESTNUM, 1
  la a0, records
  li a1, RECORDS
  call records_init

  li TESTNUM, 2
  li s0, WALKS
  li s1, 0
1:
  la a0, records
  li a1, RECORDS * RECORD_BYTES
  add a1, a1, a0
  call records_walk
  add s1, s1, a0
  addi s0, s0, -1
  bnez s0, 1b
  OOE_CHECK(s1, SUM_WALKS)

  ld ra, 24(sp)
  ld s0, 16(sp)
  ld s1, 8(sp)
  addi sp, sp, 32
  ret

records_init:
  ble a1, zero, 3f
  li a4, -1000
  li a5, 0
  li a2, RECORD_BYTES
2:
  andi a3, a5, 7
  sw a5, 4(a0)
  sw a4, 8(a0)
  sh a2, 0(a0)
  sw zero, 12(a0)
  sd zero, 16(a0)
  sh a3, 2(a0)
  addi a5, a5, 1
  addiw a4, a4, 5
  addi a0, a0, RECORD_BYTES
  bne a1, a5, 2b
3:
  ret

records_walk:
  mv a5, a0
  li a0, 0
  bgeu a5, a1, 5f
4:
  lhu a3, 0(a5)
  lw a4, 8(a5)
  add a5, a5, a3
  add a0, a0, a4
  bgtu a1, a5, 4b
  ret
5:
  ret

  .bss
  .align 12
records:
  .fill RECORDS * RECORD_BYTES, 1, 0
