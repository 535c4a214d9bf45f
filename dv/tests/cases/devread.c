#include <stdint.h>

#ifndef ROUNDS
#define ROUNDS 48
#endif

// device registers sit in the page at this offset from the pair's window
#define DEVICE_OFFSET 0xF00000

extern char eb_base[];

static volatile uint64_t table[64];
static volatile uint64_t result[2];

int main(void) {
  volatile uint64_t *device = (volatile uint64_t *)(eb_base + DEVICE_OFFSET);
  uint64_t sum = 0x0123456789abcdefull;

  // stores around each device read, so epochs hold both
  for (int r = 0; r < ROUNDS; r++) {
    for (int i = 0; i < 16; i++) table[(r + i) & 63] = sum + (uint64_t)i;
    sum += device[r & 7];
    sum ^= table[(r * 5) & 63];
  }
  result[0] = sum;
  return 0;
}
