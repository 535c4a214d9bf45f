#include <stdint.h>

// device pages: one per pair, and one page every pair writes
#define IO_DEV_BASE 0x88000000ull
#define IO_DEV_COMMON (IO_DEV_BASE + 0x4000ull)
#define IO_DEV_DENIED (IO_DEV_BASE + 0x6000ull)
#define IO_SHARED_BASE 0x89000000ull

extern volatile uint64_t tohost;

static inline unsigned io_pair(void) { return (unsigned)(((uintptr_t)&tohost - 0x80000000ull) >> 24) & 3; }

static inline volatile uint64_t *io_dev(void) {
  return (volatile uint64_t *)(uintptr_t)(IO_DEV_BASE + 0x1000ull * io_pair());
}

static inline volatile uint64_t *io_shared(void) { return (volatile uint64_t *)(uintptr_t)IO_SHARED_BASE; }

#define IO_AMO(op, width, type, addr, value)                                                   \
  ({                                                                                           \
    type io_old;                                                                               \
    __asm__ volatile(op "." width " %0, %2, %1" : "=r"(io_old), "+A"(*(addr)) : "r"(value) : "memory"); \
    io_old;                                                                                    \
  })
