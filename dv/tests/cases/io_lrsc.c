#include "io.h"

#define ROUNDS 16

static volatile uint64_t counter[8] __attribute__((aligned(64)));
static volatile uint64_t result[4];

static inline uint64_t lr_d(volatile uint64_t *addr) {
  uint64_t value;
  __asm__ volatile("lr.d %0, (%1)" : "=r"(value) : "r"(addr) : "memory");
  return value;
}

static inline uint64_t sc_d(volatile uint64_t *addr, uint64_t value) {
  uint64_t fail;
  __asm__ volatile("sc.d %0, %2, (%1)" : "=r"(fail) : "r"(addr), "r"(value) : "memory");
  return fail;
}

static inline uint32_t lr_w(volatile uint32_t *addr) {
  uint32_t value;
  __asm__ volatile("lr.w %0, (%1)" : "=r"(value) : "r"(addr) : "memory");
  return value;
}

static inline uint64_t sc_w(volatile uint32_t *addr, uint32_t value) {
  uint64_t fail;
  __asm__ volatile("sc.w %0, %2, (%1)" : "=r"(fail) : "r"(addr), "r"(value) : "memory");
  return fail;
}

int main(void) {
#ifdef AMO_SHARED
  volatile uint64_t *base = io_shared() + 8 * io_pair();
#else
  volatile uint64_t *base = counter;
#endif
  volatile uint32_t *half = (volatile uint32_t *)(base + 2);
  uint64_t fails = 0;

  // increments by reservation, each pair on its own line
  for (int r = 0; r < ROUNDS; r++) {
    fails += sc_d(base, lr_d(base) + 3);
    base[1] = (uint64_t)r;
    fails += sc_w(half, lr_w(half) + 5);
  }
  result[0] = base[0];
  result[1] = half[0];
  result[2] = fails;
  return 0;
}
