#include "io.h"

#ifndef ROUNDS
#define ROUNDS 8
#endif

static volatile uint64_t table[64];
static volatile uint64_t result[2];

int main(void) {
  volatile uint32_t *lock = (volatile uint32_t *)(io_shared() + 32);
  volatile uint64_t *dev = io_dev();
  unsigned pair = io_pair();
  uint64_t sum = 0;

  // the pairs start apart, the lock keeps each critical section whole on the manager port
  for (int k = 0; k < 400 * (int)pair; k++) table[k & 63] += (uint64_t)k;
  for (int r = 0; r < ROUNDS; r++) {
    while (IO_AMO("amoswap", "w", uint32_t, (uint32_t *)lock, 1u) != 0) {
    }
    for (int w = 0; w < 4; w++) dev[w] = ((uint64_t)pair << 48) | ((uint64_t)r << 8) | (uint64_t)w;
    *lock = 0;
    for (int k = 0; k < 800; k++) sum += table[(r + k) & 63] ^ (uint64_t)k;
    table[r & 63] = sum;
  }
  result[0] = sum;
  return 0;
}
