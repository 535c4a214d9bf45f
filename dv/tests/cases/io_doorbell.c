#include "io.h"

#define SLOTS 8
#define ROUNDS 24

// a descriptor fills four lines, the doorbell names its slot
static volatile uint64_t ring[SLOTS][32] __attribute__((aligned(64)));
static volatile uint64_t result[2];

int main(void) {
  volatile uint64_t *dev = io_dev();
  uint64_t sum = 0;

  for (int r = 0; r < ROUNDS; r++) {
    volatile uint64_t *desc = ring[r % SLOTS];
    for (int w = 0; w < 32; w++) desc[w] = ((uint64_t)r << 32) | (uint64_t)(w * 0x1111);
    dev[0] = (uint64_t)(uintptr_t)desc;
    dev[1] = (uint64_t)r;
    sum += dev[2];
    for (int k = 0; k < 16; k++) sum += ring[(r + k) % SLOTS][k];
  }
  result[0] = sum;
  result[1] = dev[0];
  return 0;
}
