#include "io.h"

#ifndef ROUNDS
#define ROUNDS 48
#endif

// lines 16 KB apart share one set in both builds, the set of the shared page
static volatile uint64_t lines[16][2048] __attribute__((aligned(16384)));
static volatile uint64_t result[2];

int main(void) {
  uint64_t sum = 0;

  for (int r = 0; r < ROUNDS; r++) {
    for (int l = 0; l < 16; l++) lines[l][r & 7] = sum + (uint64_t)(l * r);
    sum += lines[r & 15][(r + 1) & 7];
  }
  result[0] = sum;
  return 0;
}
