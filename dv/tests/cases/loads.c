#include <stdint.h>

#define LINES 1024
#define STRIDE 8

static volatile uint64_t table[LINES * STRIDE] __attribute__((aligned(64)));
static volatile uint64_t result[8];

static uint64_t next(uint64_t x) { return x * 6364136223846793005ull + 1442695040888963407ull; }

int main(void) {
  uint64_t seed = 0x243f6a8885a308d3ull;
  uint64_t sum = 0;

  // one word in every line
  for (int i = 0; i < LINES; i++) {
    seed = next(seed);
    table[i * STRIDE] = seed;
  }

  // eight loads from eight lines back to back, then a store into a line just read
  for (int pass = 0; pass < 3; pass++) {
    for (int i = 0; i < LINES; i += 8) {
      volatile uint64_t *row = &table[i * STRIDE];
      sum += row[0] ^ row[STRIDE] ^ row[2 * STRIDE] ^ row[3 * STRIDE];
      sum += row[4 * STRIDE] + row[5 * STRIDE] + row[6 * STRIDE] + row[7 * STRIDE];
      row[(pass + 1) % 8 * STRIDE] = sum;
    }
    result[pass] = sum;
  }
  return 0;
}
