#include <stdint.h>

#ifndef ROUNDS
#define ROUNDS 64
#endif

// device window at the top of the pair's 16 MB window
extern volatile uint64_t eb_dev[];

static volatile uint64_t table[64];
static volatile uint64_t result[2];

int main(void) {
  uint64_t sum = 0x0123456789abcdefull;

  // stores around each device read, so every epoch holds both
  for (int r = 0; r < ROUNDS; r++) {
    for (int i = 0; i < 16; i++) table[(r + i) & 63] = sum + (uint64_t)i;
    sum += eb_dev[r & 7];
    sum ^= table[(r * 5) & 63];
  }
  result[0] = sum;
  return 0;
}
