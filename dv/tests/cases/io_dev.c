#include "io.h"

#ifndef ROUNDS
#define ROUNDS 40
#endif

static volatile uint64_t table[64];
static volatile uint64_t result[2];
#ifdef FRONT
static volatile uint64_t fresh[ROUNDS * 8] __attribute__((aligned(64)));
#endif

int main(void) {
  volatile uint64_t *dev = io_dev();
  volatile uint32_t *dev32 = (volatile uint32_t *)dev;
  uint64_t sum = 0x5a5a;

  // device writes and reads between ordinary traffic
  for (int r = 0; r < ROUNDS; r++) {
    table[r & 63] = sum + (uint64_t)r;
    dev[r & 7] = sum ^ (uint64_t)r;
#ifdef FRONT
    // a load of a line the core has not seen, then the first ordinary store after the device write
    sum += fresh[8 * r];
    table[(r + 32) & 63] = sum;
#endif
    dev32[16 + (r & 7)] = (uint32_t)(r * 7 + 1);
    sum += dev[(r + 1) & 7];
    sum += dev32[16 + ((r + 3) & 7)];
    for (int k = 0; k < 24; k++) sum += table[(r + k) & 63] ^ (uint64_t)k;
#ifdef FRONT
    // a device read far from the start of its epoch
    sum += dev[(r + 5) & 7];
#endif
  }
#ifdef IO_DENIED
  // one write and one read of a page that no domain may use
  volatile uint64_t *denied = (volatile uint64_t *)(uintptr_t)IO_DEV_DENIED;
  denied[0] = sum;
  sum += denied[1];
#endif
  result[0] = sum;
  result[1] = dev[3];
  return 0;
}
