#include "io.h"

static volatile uint64_t own[16] __attribute__((aligned(64))) = {
    0x0101010101010101ull, 0x0202020202020202ull, 0x0303030303030303ull, 0x0404040404040404ull,
    0x0505050505050505ull, 0x0606060606060606ull, 0x0707070707070707ull, 0x0808080808080808ull,
    0x1111111111111111ull, 0x1212121212121212ull, 0x1313131313131313ull, 0x1414141414141414ull,
    0x1515151515151515ull, 0x1616161616161616ull, 0x1717171717171717ull, 0x1818181818181818ull};
static volatile uint64_t result[4];

#define TEXT(n) #n
#define NOPS(n) ".rept " TEXT(n) "\n nop\n .endr\n"

int main(void) {
  uint64_t first, second, third;

  // the nops put each access at a fixed count of the trace
#if defined(HEAD_WRAP)
  // device reads at 10 and 20
  volatile uint64_t *line = io_dev() + 32;
  __asm__ volatile(NOPS(4)
                   "ld %0, 16(%3)\n" NOPS(9)
                   "ld %1, 48(%3)\n" NOPS(9)
                   "li %2, 0\n"
                   : "=&r"(first), "=&r"(second), "=&r"(third)
                   : "r"(line)
                   : "memory");
#elif defined(HEAD_LR)
  // a shared load-reserved at 60 and a load of a private line at 63
  volatile uint64_t *shared = io_shared() + 8 * io_pair();
  volatile uint64_t *near = own + 8;
  shared[0] = 0x5a5a000000000001ull;
  __asm__ volatile(NOPS(43)
                   "lr.d %0, (%3)\n" NOPS(2)
                   "ld %1, 0(%4)\n" NOPS(9)
                   "li %2, 0\n"
                   : "=&r"(first), "=&r"(second), "=&r"(third)
                   : "r"(shared), "r"(near)
                   : "memory");
#else
  // load-reserveds of X at 40 and of Y at 50, a store-conditional to X at 60
  volatile uint64_t *shared = io_shared() + 8 * io_pair();
  volatile uint64_t *priv = own;
#if defined(HEAD_X_SHARED)
  volatile uint64_t *x = shared, *y = priv;
#else
  volatile uint64_t *x = priv, *y = shared;
#endif
  shared[0] = 0x5a5a000000000002ull;
  __asm__ volatile(NOPS(20)
                   "lr.d %0, (%3)\n" NOPS(9)
                   "lr.d %1, (%4)\n" NOPS(9)
                   "sc.d %2, %5, (%3)\n" NOPS(9)
                   : "=&r"(first), "=&r"(second), "=&r"(third)
                   : "r"(x), "r"(y), "r"(0x5c5c00000000003cull)
                   : "memory");
#endif
  result[0] = first;
  result[1] = second;
  result[2] = third;
  return 0;
}
