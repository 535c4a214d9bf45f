#include <stdint.h>

#ifndef LINES
#define LINES 256
#endif
#ifndef PASSES
#define PASSES 4
#endif
#ifndef STORE_BYTE
#define STORE_BYTE 0
#endif

// first in the data section, so every variant and pair holds it at the same window offset
static volatile uint8_t buffer[LINES * 64] __attribute__((section(".data.buffer"), aligned(4096)));
static volatile uint64_t result[2];

int main(void) {
  uint64_t sum = 0;

  // one byte into every line, read back at once as a halfword when asked
  for (int pass = 0; pass < PASSES; pass++) {
    for (int i = 0; i < LINES; i++) {
      volatile uint8_t *line = &buffer[i * 64];
      line[STORE_BYTE] = (uint8_t)(3 + pass + i);
#ifdef LOAD_BACK
      sum += *(volatile uint16_t *)line;
#endif
    }
  }
  result[0] = sum;
  return 0;
}
