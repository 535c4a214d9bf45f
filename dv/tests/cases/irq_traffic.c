#include "io.h"

#ifndef ROUNDS
#define ROUNDS 30
#endif

static volatile uint64_t table[128];
static volatile uint64_t result[2];

int main(void) {
  volatile uint64_t *dev = io_dev();
  uint64_t sum = 1;

  // long stretches of loads and stores with a device read every round
  for (int r = 0; r < ROUNDS; r++) {
    for (int k = 0; k < 64; k++) {
      table[(r * 5 + k) & 127] = sum ^ (uint64_t)k;
      sum += table[(r + k * 3) & 127];
    }
    sum += dev[r & 3];
    dev[4 + (r & 3)] = sum;
  }
  result[0] = sum;
  return 0;
}
