#include <stdint.h>

#ifndef ROUNDS
#define ROUNDS 400
#endif

static volatile uint64_t line_a[8] __attribute__((aligned(64)));
static volatile uint64_t line_b[8] __attribute__((aligned(64)));
static volatile uint64_t result[2];

int main(void) {
  uint64_t sum = 0;
  volatile uint8_t *a_bytes = (volatile uint8_t *)line_a;

  // the same two lines are written and read back in every epoch
  for (int r = 0; r < ROUNDS; r++) {
    line_a[r & 7] = (uint64_t)r * 0x9e3779b97f4a7c15ull;
    a_bytes[(r * 13) & 63] = (uint8_t)r;
    line_b[(r + 3) & 7] = sum;
    sum += line_a[(r + 1) & 7] + a_bytes[(r * 7) & 63];
    sum ^= line_b[r & 7];
  }
  result[0] = sum;
  result[1] = line_a[0] + line_b[7];
  return 0;
}
