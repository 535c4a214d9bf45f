#include <stdint.h>

#ifndef LEAD
#define LEAD 300
#endif
#ifndef GAP
#define GAP 100
#endif

// two lines, and no store ahead of the first one
static volatile uint64_t lines[16] __attribute__((aligned(64)));
static volatile uint64_t result;

static void idle(int rounds) {
  for (int i = 0; i < rounds; i++) __asm__ volatile("nop");
}

int main(void) {
  idle(LEAD);

  // the same word in two epochs, so the buffer holds two copies of the line
  lines[0] = 0x1111222233334444ull;
  lines[0] = 0x5555666677778888ull;

  // a store to the other line writes the second copy into its bank
  idle(GAP);
  lines[8] = 0x9999aaaabbbbccccull;
  idle(10);

  result = lines[0];
  idle(GAP);
  return 0;
}
