#include <stdint.h>

#ifndef ROUNDS
#define ROUNDS 2400
#endif

// single-beat stores to lines scattered over the sets: ten pointers walk the window with
// different odd strides, one store and one add each
#define FIRST_LINE (0x100000 / 64)
#define SD_ADD(p, s) "sd " p ", 0(" p ")\n\tadd " p ", " p ", " s "\n\t"

// with UNIQUE_VALUES each store writes 16 * (round % 16) + pointer into every byte, so two
// stores that meet at one address always differ in every byte
#define SD_VALUE(p, s) "sd %5, 0(" p ")\n\tadd " p ", " p ", " s "\n\tadd %5, %5, %11\n\t"

extern char eb_base[];

static volatile uint64_t result[2];

int main(void) {
  uint64_t base = (uint64_t)eb_base + 64ull * FIRST_LINE;
  uint64_t p0 = base + 64ull * 0, s0 = 64ull * 23;
  uint64_t p1 = base + 64ull * 1117, s1 = 64ull * 29;
  uint64_t p2 = base + 64ull * 2235, s2 = 64ull * 31;
  uint64_t p3 = base + 64ull * 3349, s3 = 64ull * 37;
  uint64_t p4 = base + 64ull * 4463, s4 = 64ull * 41;
  uint64_t p5 = base + 64ull * 5581, s5 = 64ull * 43;
  uint64_t p6 = base + 64ull * 6691, s6 = 64ull * 47;
  uint64_t p7 = base + 64ull * 7807, s7 = 64ull * 53;
  uint64_t p8 = base + 64ull * 8923, s8 = 64ull * 59;
  uint64_t p9 = base + 64ull * 10039, s9 = 64ull * 67;

#ifdef UNIQUE_VALUES
  const uint64_t lanes = 0x0101010101010101ull;
  for (int r = 0; r < ROUNDS; r++) {
    uint64_t value = (uint64_t)(16 * (r & 15)) * lanes;

    // two statements of five pointers, because an asm takes at most 30 operands
    __asm__ volatile(SD_VALUE("%0", "%6") SD_VALUE("%1", "%7") SD_VALUE("%2", "%8")
                         SD_VALUE("%3", "%9") SD_VALUE("%4", "%10")
                     : "+r"(p0), "+r"(p1), "+r"(p2), "+r"(p3), "+r"(p4), "+r"(value)
                     : "r"(s0), "r"(s1), "r"(s2), "r"(s3), "r"(s4), "r"(lanes)
                     : "memory");
    __asm__ volatile(SD_VALUE("%0", "%6") SD_VALUE("%1", "%7") SD_VALUE("%2", "%8")
                         SD_VALUE("%3", "%9") SD_VALUE("%4", "%10")
                     : "+r"(p5), "+r"(p6), "+r"(p7), "+r"(p8), "+r"(p9), "+r"(value)
                     : "r"(s5), "r"(s6), "r"(s7), "r"(s8), "r"(s9), "r"(lanes)
                     : "memory");
  }
#else
  for (int r = 0; r < ROUNDS; r++) {
    __asm__ volatile(SD_ADD("%0", "%10") SD_ADD("%1", "%11") SD_ADD("%2", "%12")
                         SD_ADD("%3", "%13") SD_ADD("%4", "%14") SD_ADD("%5", "%15")
                             SD_ADD("%6", "%16") SD_ADD("%7", "%17") SD_ADD("%8", "%18")
                                 SD_ADD("%9", "%19")
                     : "+r"(p0), "+r"(p1), "+r"(p2), "+r"(p3), "+r"(p4), "+r"(p5), "+r"(p6),
                       "+r"(p7), "+r"(p8), "+r"(p9)
                     : "r"(s0), "r"(s1), "r"(s2), "r"(s3), "r"(s4), "r"(s5), "r"(s6), "r"(s7),
                       "r"(s8), "r"(s9)
                     : "memory");
  }
#endif
  result[0] = p0 ^ p9;
  return 0;
}
