/* Shared helpers of the RVV programs */
#ifndef SPH_PROGRAM_COMMON_H
#define SPH_PROGRAM_COMMON_H

#include <stddef.h>
#include <stdint.h>

/* Fixed pseudo-random sequence, so that every build gives the same data */
static uint64_t lcg_state = 0x2545f4914f6cdd1dull;

static inline uint32_t lcg_next(void) {
  lcg_state = lcg_state * 6364136223846793005ull + 1442695040888963407ull;
  return (uint32_t)(lcg_state >> 33);
}

static inline double lcg_value(void) {
  return (double)(int32_t)(lcg_next() % 2001u - 1000) / 64.0;
}

/* Set vl at SEW 64 and LMUL 1 or 2, kept as written because the compiler may otherwise pick
   a fractional LMUL of the same ratio, which lies outside the subset */
static inline size_t set_vl_e64m1(size_t avl) {
  size_t vl;
  __asm__ volatile("vsetvli %0, %1, e64, m1, ta, ma" : "=r"(vl) : "r"(avl));
  return vl;
}

static inline size_t set_vl_e64m2(size_t avl) {
  size_t vl;
  __asm__ volatile("vsetvli %0, %1, e64, m2, ta, ma" : "=r"(vl) : "r"(avl));
  return vl;
}

#endif
