// Cross-check program: run every case and print its trap

#include <stdint.h>

struct isa_case {
  uint64_t satp;
  uint64_t vsatp;
  uint64_t hgatp;
  uint64_t va;
  int access;
  int priv;
  int virt;
  int sum;
  int mxr;
  int vsum;
  int vmxr;
  int madue;
  int mpbmte;
  int hadue;
  int hpbmte;
  int mprv;
  uint64_t token;
  uint64_t pa;
};

#include "isa_cases.h"

#define STUB_VA_S 0x10000000ull
#define STUB_VA_U 0x10001000ull
#define ACCESS_FETCH 0
#define ACCESS_LOAD 1
#define ACCESS_STORE 2
#define ACCESS_AMO 3
#define MSTATUS_MPP (3ull << 11)
#define MSTATUS_MPRV (1ull << 17)
#define MSTATUS_SUM (1ull << 18)
#define MSTATUS_MXR (1ull << 19)
#define MSTATUS_MPV (1ull << 39)
#define MENVCFG_ADUE (1ull << 61)
#define MENVCFG_PBMTE (1ull << 62)

volatile uint64_t tohost __attribute__((section(".tohost"), aligned(64)));
volatile uint64_t fromhost __attribute__((section(".tohost"), aligned(64)));

extern uint64_t trap_record[5];
extern void enter_lower(uint64_t va, uint64_t token, uint64_t pc);
extern void enter_mprv(uint64_t va, uint64_t token, uint64_t pc);
extern char mprv_base[];

// Write one character through the host interface, once the host has taken the last command
static void put_char(char c) {
  while (tohost != 0) {
    if (fromhost != 0) fromhost = 0;
  }
  tohost = (1ull << 56) | (1ull << 48) | (uint8_t)c;
}

static void put_string(const char *s) {
  while (*s) put_char(*s++);
}

static void put_hex(uint64_t value) {
  for (int shift = 60; shift >= 0; shift -= 4) put_char("0123456789abcdef"[(value >> shift) & 15]);
}

static void put_decimal(uint64_t value) {
  char digits[24];
  int count = 0;
  do {
    digits[count++] = (char)('0' + value % 10);
    value /= 10;
  } while (value != 0);
  while (count > 0) put_char(digits[--count]);
}

void htif_exit(int code) {
  while (tohost != 0) {
  }
  tohost = ((uint64_t)code << 1) | 1;
  for (;;) {
  }
}

int main(void) {
  unsigned image_words = sizeof(isa_image) / sizeof(isa_image[0]);
  unsigned cases = sizeof(isa_cases) / sizeof(isa_cases[0]);

  // Copy the page tables and the target words into place
  for (unsigned i = 0; i < image_words; i++) *(volatile uint64_t *)isa_image[i][0] = isa_image[i][1];
  put_string("isa: image of ");
  put_decimal(image_words);
  put_string(" words loaded\n");

  for (unsigned i = 0; i < cases; i++) {
    const struct isa_case *c = &isa_cases[i];
    uint64_t status;
    uint64_t envcfg = (c->madue ? MENVCFG_ADUE : 0) | (c->mpbmte ? MENVCFG_PBMTE : 0);
    uint64_t henvcfg = (c->hadue ? MENVCFG_ADUE : 0) | (c->hpbmte ? MENVCFG_PBMTE : 0);
    uint64_t vsstatus;
    uint64_t slot = 8 * (uint64_t)(
        c->access == ACCESS_LOAD ? 0 : c->access == ACCESS_STORE ? 1 : c->access == ACCESS_AMO ? 2 : 3);
    uint64_t stub = (c->priv == 0 ? STUB_VA_U : STUB_VA_S) + slot;
    uint64_t cause;
    uint64_t data;
    uint64_t gpa4 = 0;
    int implicit = 0;

    // Set the translation state for this case
    __asm__ volatile("csrw satp, %0" : : "r"(c->satp));
    __asm__ volatile("csrw 0x280, %0" : : "r"(c->vsatp));
    __asm__ volatile("csrw 0x680, %0" : : "r"(c->hgatp));
    __asm__ volatile("csrw menvcfg, %0" : : "r"(envcfg));
    __asm__ volatile("csrw 0x60a, %0" : : "r"(henvcfg));
    __asm__ volatile("csrr %0, 0x200" : "=r"(vsstatus));
    vsstatus &= ~(MSTATUS_SUM | MSTATUS_MXR);
    vsstatus |= (c->vsum ? MSTATUS_SUM : 0) | (c->vmxr ? MSTATUS_MXR : 0);
    __asm__ volatile("csrw 0x200, %0" : : "r"(vsstatus));
    __asm__ volatile("csrr %0, mstatus" : "=r"(status));
    status &= ~(MSTATUS_MPP | MSTATUS_MPRV | MSTATUS_SUM | MSTATUS_MXR | MSTATUS_MPV);
    status |= ((uint64_t)c->priv << 11) | (c->sum ? MSTATUS_SUM : 0) | (c->mxr ? MSTATUS_MXR : 0) |
              (c->virt ? MSTATUS_MPV : 0);
    __asm__ volatile("csrw mstatus, %0" : : "r"(status));
    __asm__ volatile("sfence.vma" : : : "memory");
    __asm__ volatile(".insn r 0x73, 0, 0x11, x0, x0, x0" : : : "memory");
    __asm__ volatile(".insn r 0x73, 0, 0x31, x0, x0, x0" : : : "memory");

    // Run the access and read what it reached. An access under MPRV ends with an M-mode ecall.
    if (c->mprv)
      enter_mprv(c->va, c->token, (uint64_t)mprv_base + slot);
    else
      enter_lower(c->va, c->token, stub);
    cause = trap_record[0];
    data = trap_record[2];
    if (cause == 8 || cause == 9 || cause == 10 || cause == 11) {
      cause = 0;
      if (c->access == ACCESS_STORE) data = *(volatile uint64_t *)c->pa;
    } else {
      data = 0;
    }
    if (cause == 20 || cause == 21 || cause == 23) {
      gpa4 = trap_record[3];
      implicit = trap_record[4] != 0 && (trap_record[4] & 3) == 0;
    }

    put_string("T ");
    put_decimal(i);
    put_char(' ');
    put_decimal(cause);
    put_char(' ');
    put_hex(data);
    put_char(' ');
    put_hex(cause == 0 ? 0 : trap_record[1]);
    put_char(' ');
    put_hex(gpa4);
    put_char(' ');
    put_decimal((uint64_t)implicit);
    put_char('\n');
  }
  put_string("isa: done\n");
  return 0;
}
