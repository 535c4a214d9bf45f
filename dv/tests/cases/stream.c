#include <stdint.h>

#ifndef STREAM_KB
#define STREAM_KB 64
#endif

#define WORDS (STREAM_KB * 1024 / 8)

static volatile uint64_t buffer[WORDS] __attribute__((aligned(64)));
static volatile uint64_t result[2];

int main(void) {
  uint64_t value = 0x5a5a000000000000ull;

  // four lines of back-to-back stores per round
  for (int i = 0; i < WORDS; i += 32) {
    uint64_t v1 = value + 1, v2 = value + 2, v3 = value + 3;
    uint64_t v4 = value + 4, v5 = value + 5, v6 = value + 6, v7 = value + 7;
    volatile uint64_t *line = &buffer[i];
    __asm__ volatile(
        "sd %0, 0(%8)\n\tsd %1, 8(%8)\n\tsd %2, 16(%8)\n\tsd %3, 24(%8)\n\t"
        "sd %4, 32(%8)\n\tsd %5, 40(%8)\n\tsd %6, 48(%8)\n\tsd %7, 56(%8)\n\t"
        "sd %1, 64(%8)\n\tsd %0, 72(%8)\n\tsd %3, 80(%8)\n\tsd %2, 88(%8)\n\t"
        "sd %5, 96(%8)\n\tsd %4, 104(%8)\n\tsd %7, 112(%8)\n\tsd %6, 120(%8)\n\t"
        "sd %2, 128(%8)\n\tsd %3, 136(%8)\n\tsd %0, 144(%8)\n\tsd %1, 152(%8)\n\t"
        "sd %6, 160(%8)\n\tsd %7, 168(%8)\n\tsd %4, 176(%8)\n\tsd %5, 184(%8)\n\t"
        "sd %3, 192(%8)\n\tsd %2, 200(%8)\n\tsd %1, 208(%8)\n\tsd %0, 216(%8)\n\t"
        "sd %7, 224(%8)\n\tsd %6, 232(%8)\n\tsd %5, 240(%8)\n\tsd %4, 248(%8)"
        :
        : "r"(value), "r"(v1), "r"(v2), "r"(v3), "r"(v4), "r"(v5), "r"(v6), "r"(v7), "r"(line)
        : "memory");
    value += 8;
  }
  result[0] = buffer[WORDS - 1] + buffer[0];
  return 0;
}
