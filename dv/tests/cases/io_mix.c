#include <stdint.h>

// device window at the top of the pair's 16 MB window
extern volatile uint64_t eb_dev[];
#define DEV64 (eb_dev)
#define DEV32 ((volatile uint32_t *)(eb_dev + 32))
#define DEV8 ((volatile uint8_t *)(eb_dev + 64))

static volatile uint64_t words[16];
static volatile uint32_t halves[16];
static volatile uint64_t result[8];

#define AMO(op, width, type, ptr, value)                                          \
  ({                                                                             \
    type old_;                                                                   \
    __asm__ volatile(#op "." #width " %0, %2, (%1)"                              \
                     : "=r"(old_)                                                \
                     : "r"(ptr), "r"(value)                                      \
                     : "memory");                                                \
    old_;                                                                        \
  })

static uint64_t lr_d(volatile uint64_t *ptr) {
  uint64_t value;
  __asm__ volatile("lr.d %0, (%1)" : "=r"(value) : "r"(ptr) : "memory");
  return value;
}

static uint64_t sc_d(volatile uint64_t *ptr, uint64_t value) {
  uint64_t fail;
  __asm__ volatile("sc.d %0, %2, (%1)" : "=r"(fail) : "r"(ptr), "r"(value) : "memory");
  return fail;
}

static uint32_t lr_w(volatile uint32_t *ptr) {
  uint32_t value;
  __asm__ volatile("lr.w %0, (%1)" : "=r"(value) : "r"(ptr) : "memory");
  return value;
}

static uint64_t sc_w(volatile uint32_t *ptr, uint32_t value) {
  uint64_t fail;
  __asm__ volatile("sc.w %0, %2, (%1)" : "=r"(fail) : "r"(ptr), "r"(value) : "memory");
  return fail;
}

int main(void) {
  uint64_t acc = 0x0123456789abcdefull;

  // device writes and reads of three widths
  for (int i = 0; i < 8; i++) DEV64[i] = acc + 0x1111ull * i;
  for (int i = 0; i < 8; i++) acc += DEV64[7 - i] ^ (uint64_t)i;
  for (int i = 0; i < 4; i++) DEV32[i] = (uint32_t)(acc >> i);
  for (int i = 0; i < 4; i++) acc += DEV32[i];
  DEV8[3] = (uint8_t)acc;
  acc += DEV8[3];

  // every amo, word and doubleword
  for (int i = 0; i < 16; i++) {
    words[i] = 0x0101010101010101ull * (uint64_t)(i + 1);
    halves[i] = 0x01010101u * (uint32_t)(i + 1);
  }
  acc += AMO(amoadd, d, uint64_t, &words[0], acc);
  acc += AMO(amoswap, d, uint64_t, &words[1], acc);
  acc += AMO(amoand, d, uint64_t, &words[2], acc);
  acc += AMO(amoor, d, uint64_t, &words[3], acc);
  acc += AMO(amoxor, d, uint64_t, &words[4], acc);
  acc += AMO(amomin, d, uint64_t, &words[5], acc);
  acc += AMO(amomax, d, uint64_t, &words[6], acc);
  acc += AMO(amominu, d, uint64_t, &words[7], acc);
  acc += AMO(amomaxu, d, uint64_t, &words[8], acc);
  acc += AMO(amoadd, w, uint64_t, &halves[0], acc);
  acc += AMO(amoswap, w, uint64_t, &halves[1], acc);
  acc += AMO(amoand, w, uint64_t, &halves[2], acc);
  acc += AMO(amoor, w, uint64_t, &halves[3], acc);
  acc += AMO(amoxor, w, uint64_t, &halves[4], acc);
  acc += AMO(amomin, w, uint64_t, &halves[5], acc);
  acc += AMO(amomax, w, uint64_t, &halves[6], acc);
  acc += AMO(amominu, w, uint64_t, &halves[7], acc);
  acc += AMO(amomaxu, w, uint64_t, &halves[8], acc);

  // load-reserved and store-conditional pairs, then one without a reservation
  for (int i = 0; i < 4; i++) {
    uint64_t seen = lr_d(&words[9 + i]);
    acc += sc_d(&words[9 + i], seen + acc);
    uint32_t half = lr_w(&halves[9 + i]);
    acc += sc_w(&halves[9 + i], half ^ (uint32_t)acc);
  }
  acc += sc_d(&words[15], acc);

  // the device reports the result
  DEV64[16] = acc;
  result[0] = acc + DEV64[16];
  return 0;
}
