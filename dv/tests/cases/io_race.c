#include "io.h"

#ifndef ROUNDS
#define ROUNDS 64
#endif

static volatile uint64_t table[32];
static volatile uint64_t result[2];

int main(void) {
  volatile uint64_t *word = io_shared() + 16;
  uint64_t sum = 0;

  // every pair adds one to the same shared word
  for (int r = 0; r < ROUNDS; r++) {
    sum += IO_AMO("amoadd", "d", uint64_t, (uint64_t *)word, 1ull);
    for (int k = 0; k < 4 + (int)(io_pair() * 3); k++) table[(r + k) & 31] += (uint64_t)k;
  }
  result[0] = sum;
  result[1] = table[5];
  return 0;
}
