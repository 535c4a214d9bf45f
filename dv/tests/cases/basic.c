#include <stdint.h>

#define WORDS 256

static volatile uint64_t table[WORDS];
static volatile uint8_t bytes[128];
static volatile uint64_t result[8];

static uint64_t next(uint64_t x) { return x * 6364136223846793005ull + 1442695040888963407ull; }

int main(void) {
  uint64_t seed = 0x0123456789abcdefull;
  uint64_t sum = 0;

  // fill and read back
  for (int i = 0; i < WORDS; i++) {
    seed = next(seed);
    table[i] = seed;
  }
  for (int i = 0; i < WORDS; i++) {
    sum += table[i] ^ (uint64_t)i;
  }
  result[0] = sum;

  // narrow stores into wide words
  volatile uint32_t *words = (volatile uint32_t *)table;
  volatile uint16_t *halves = (volatile uint16_t *)table;
  for (int i = 0; i < 64; i++) {
    words[i * 3] = (uint32_t)(sum >> (i & 31));
    halves[i * 5 + 1] = (uint16_t)i;
    bytes[i] = (uint8_t)(sum + i);
  }
  for (int i = 0; i < 64; i++) {
    sum += table[i] + words[i * 2 + 1] + bytes[i];
  }
  result[1] = sum;

  // read back with signed widths
  int64_t signed_sum = 0;
  volatile int8_t *sbytes = (volatile int8_t *)bytes;
  volatile int16_t *shalves = (volatile int16_t *)table;
  volatile int32_t *swords = (volatile int32_t *)table;
  for (int i = 0; i < 64; i++) {
    signed_sum += sbytes[i] + shalves[i] + swords[i + 7];
  }
  result[2] = (uint64_t)signed_sum;
  return 0;
}
