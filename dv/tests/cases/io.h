#include <stdint.h>

// the pair's device window, a device page no domain may use, and the page all pairs share
#define IO_DEV_DENIED 0x88006000ull
#define IO_SHARED_BASE 0x89000000ull

extern volatile uint64_t tohost;
extern volatile uint64_t eb_dev[];

static inline unsigned io_pair(void) { return (unsigned)(((uintptr_t)&tohost - 0x80000000ull) >> 24) & 3; }

static inline volatile uint64_t *io_dev(void) { return eb_dev; }

static inline volatile uint64_t *io_shared(void) { return (volatile uint64_t *)(uintptr_t)IO_SHARED_BASE; }

#define IO_AMO(op, width, type, addr, value)                                                   \
  ({                                                                                           \
    type io_old;                                                                               \
    __asm__ volatile(op "." width " %0, %2, %1" : "=r"(io_old), "+A"(*(addr)) : "r"(value) : "memory"); \
    io_old;                                                                                    \
  })
