#include <stdint.h>

#ifndef ROUNDS
#define ROUNDS 24
#endif

static volatile uint64_t lines[4][8] __attribute__((aligned(64)));
static volatile uint64_t result[8];

// a store to the line, then at once an atomic on another word of it
#define STORE_AMO(op, width, type, line, store_value, word, value)                            \
  ({                                                                                       \
    type old;                                                                              \
    __asm__ volatile("sd %2, 8(%1)\n\t" op "." width " %0, %3, (%4)"                       \
                     : "=&r"(old)                                                          \
                     : "r"(line), "r"(store_value), "r"(value), "r"(word)                  \
                     : "memory");                                                          \
    old;                                                                                   \
  })

// a store to the line, then at once a store-conditional to it with no reservation
static inline uint64_t store_sc(volatile uint64_t *line, uint64_t store_value, uint64_t value) {
  uint64_t fail;
  __asm__ volatile("sd %2, 8(%1)\n\tsc.d %0, %3, (%1)"
                   : "=&r"(fail)
                   : "r"(line), "r"(store_value), "r"(value)
                   : "memory");
  return fail;
}

// load-reserved, a store to another word of the line, then the store-conditional
static inline uint64_t lr_store_sc(volatile uint64_t *line, uint64_t store_value, uint64_t add) {
  uint64_t fail, old;
  __asm__ volatile("lr.d %1, (%2)\n\tsd %3, 16(%2)\n\tadd %1, %1, %4\n\tsc.d %0, %1, (%2)"
                   : "=&r"(fail), "=&r"(old)
                   : "r"(line), "r"(store_value), "r"(add)
                   : "memory");
  return fail;
}

int main(void) {
  uint64_t sum = 0;
  uint64_t fails = 0;

  for (int l = 0; l < 4; l++)
    for (int i = 0; i < 8; i++) lines[l][i] = 0x1111111111111111ull * (uint64_t)(i + 1) + (uint64_t)l;

  for (int r = 0; r < ROUNDS; r++) {
    volatile uint64_t *line = lines[r & 3];
    uint64_t v = 0x9000000000000021ull + (uint64_t)r * 0x1000300050007ull;
    sum += STORE_AMO("amoswap", "d", uint64_t, line, v ^ 1, line, v);
    sum += STORE_AMO("amoadd", "d", uint64_t, line, v ^ 2, line, v >> 5);
    sum += STORE_AMO("amoxor", "d", uint64_t, line, v ^ 3, line + 2, v << 3);
    sum += STORE_AMO("amoand", "d", uint64_t, line, v ^ 4, line + 3, ~v);
    sum += STORE_AMO("amoor", "d", uint64_t, line, v ^ 5, line + 4, v >> 9);
    sum += STORE_AMO("amomin", "d", uint64_t, line, v ^ 6, line + 5, v);
    sum += STORE_AMO("amomaxu", "d", uint64_t, line, v ^ 7, line + 6, v << 1);
    sum += (uint32_t)STORE_AMO("amoadd", "w", uint32_t, line, v ^ 8, (volatile uint32_t *)(line + 7),
                               (uint32_t)v);
    fails += store_sc(line, v ^ 9, v + 1);
    fails += lr_store_sc(line, v ^ 10, 3);
    line[7] = sum;
  }
  for (int l = 0; l < 4; l++) result[l] = lines[l][0] ^ lines[l][3];
  result[4] = sum;
  result[5] = fails;
  return 0;
}
