#include "io.h"

#ifndef ROUNDS
#define ROUNDS 4
#endif

// every amo at 4 and 8 bytes, each followed by a store to the same line
static volatile uint64_t words[16] __attribute__((aligned(64)));
static volatile uint64_t result[24];

int main(void) {
#ifdef AMO_SHARED
  volatile uint64_t *base = io_shared() + 8 * io_pair();
#else
  volatile uint64_t *base = words;
#endif
  uint64_t *d = (uint64_t *)base;
  uint32_t *w = (uint32_t *)(base + 4);
  uint64_t sum = 0;

  for (int i = 0; i < 8; i++) base[i] = 0x0123456789abcdefull * (uint64_t)(i + 1);
  for (int r = 0; r < ROUNDS; r++) {
    uint64_t v = 0x8000000000000011ull + (uint64_t)r * 0x10001ull;
    sum += IO_AMO("amoswap", "d", uint64_t, d, v);
    base[1] = sum;
    sum += IO_AMO("amoadd", "d", uint64_t, d, v);
    base[2] = sum;
    sum += IO_AMO("amoxor", "d", uint64_t, d, v);
    sum += IO_AMO("amoand", "d", uint64_t, d, ~v);
    base[1] += 1;
    sum += IO_AMO("amoor", "d", uint64_t, d, v >> 3);
    sum += IO_AMO("amomin", "d", uint64_t, d, v);
    sum += IO_AMO("amomax", "d", uint64_t, d, v >> 1);
    sum += IO_AMO("amominu", "d", uint64_t, d, v);
    sum += IO_AMO("amomaxu", "d", uint64_t, d, v << 1);
    base[3] = d[0];
    sum += (uint32_t)IO_AMO("amoswap", "w", uint32_t, w, (uint32_t)v);
    base[5] = sum;
    sum += (uint32_t)IO_AMO("amoadd", "w", uint32_t, w + 1, (uint32_t)(v >> 7));
    sum += (uint32_t)IO_AMO("amoxor", "w", uint32_t, w, 0xa5a5a5a5u);
    sum += (uint32_t)IO_AMO("amoand", "w", uint32_t, w + 1, 0xfff0fff0u);
    sum += (uint32_t)IO_AMO("amoor", "w", uint32_t, w, 0x80000001u);
    base[6] = sum;
    sum += (uint32_t)IO_AMO("amomin", "w", uint32_t, w, (uint32_t)r - 5u);
    sum += (uint32_t)IO_AMO("amomax", "w", uint32_t, w + 1, 0x7ffffff0u);
    sum += (uint32_t)IO_AMO("amominu", "w", uint32_t, w, 0x10u + (uint32_t)r);
    sum += (uint32_t)IO_AMO("amomaxu", "w", uint32_t, w + 1, 0xfffffff0u);
    base[7] = w[0] ^ w[1];
  }
  for (int i = 0; i < 8; i++) result[i] = base[i];
  result[8] = sum;
  return 0;
}
