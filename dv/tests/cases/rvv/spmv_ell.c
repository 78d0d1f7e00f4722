/* Sparse matrix-vector product, ELL, all rows at once with 32-bit indices */
#include <riscv_vector.h>

#include "common.h"

#define ROWS 64
#define SLOTS 6

static double values[SLOTS * ROWS];
static uint32_t column_offsets[SLOTS * ROWS];
static double x[ROWS];
static double y[ROWS];

/* Fill each slot column, padding short rows with zero entries */
static void build(void) {
  for (int i = 0; i < ROWS; i++) x[i] = lcg_value();
  for (int row = 0; row < ROWS; row++) {
    int entries = 2 + (int)(lcg_next() % (SLOTS - 1));
    for (int slot = 0; slot < SLOTS; slot++) {
      int column = (row + slot * 5 + (int)(lcg_next() % 3)) % ROWS;
      values[slot * ROWS + row] = slot < entries ? lcg_value() : 0.0;
      column_offsets[slot * ROWS + row] = (uint32_t)column * sizeof(double);
    }
  }
}

int main(void) {
  build();
  size_t vl = set_vl_e64m1(ROWS);
  vfloat64m1_t sum = __riscv_vfmv_v_f_f64m1(0.0, vl);
  for (int slot = 0; slot < SLOTS; slot++) {
    /* Load the indices at LMUL 1, because fractional LMUL is outside the subset */
    vuint32m1_t offsets = __riscv_vle32_v_u32m1(&column_offsets[slot * ROWS], vl);
    vfloat64m1_t a = __riscv_vle64_v_f64m1(&values[slot * ROWS], vl);
    vfloat64m1_t xs = __riscv_vloxei32_v_f64m1(x, __riscv_vlmul_trunc_v_u32m1_u32mf2(offsets), vl);
    sum = __riscv_vfmacc_vv_f64m1(sum, a, xs, vl);
  }
  __riscv_vse64_v_f64m1(y, sum, vl);
  return 0;
}
