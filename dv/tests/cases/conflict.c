#include <stdint.h>

// lines 16 KB apart share a set in both builds
#define STRIDE_WORDS (16384 / 8)
#define LINES 12
#define ROUNDS 24

static volatile uint64_t region[LINES * STRIDE_WORDS] __attribute__((aligned(64)));
static volatile uint64_t result[2];

#ifdef SPACING
// register-only work between stores, about five instructions a step
static uint64_t spin(uint64_t x) {
  for (int k = 0; k < SPACING; k++) x = x * 6364136223846793005ull + (x >> 17);
  return x;
}
#endif

int main(void) {
  uint64_t sum = 0;

  for (int r = 0; r < ROUNDS; r++) {
    for (int i = 0; i < LINES; i++) {
      region[i * STRIDE_WORDS + (r & 7)] = ((uint64_t)r << 32) | (uint64_t)i;
#ifdef SPACING
      sum = spin(sum + (uint64_t)i);
#endif
#ifdef LOAD_BACK
      sum += region[i * STRIDE_WORDS + ((r + 3) & 7)];
#endif
    }
    for (int i = 0; i < LINES; i += 3) {
      sum += region[i * STRIDE_WORDS + ((r + 5) & 7)];
    }
  }
  result[0] = sum;
  return 0;
}
