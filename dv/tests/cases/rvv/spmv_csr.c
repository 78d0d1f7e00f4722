/* Sparse matrix-vector product, CSR, one row at a time with an ordered sum */
#include <riscv_vector.h>

#include "common.h"

#define ROWS 40
#define MAX_ROW 24

static double values[ROWS * MAX_ROW];
static uint64_t column_offsets[ROWS * MAX_ROW];
static uint32_t row_start[ROWS + 1];
static double x[ROWS];
static double y[ROWS];

/* Build a banded matrix with some entries far from the diagonal */
static void build(void) {
  uint32_t count = 0;
  for (int i = 0; i < ROWS; i++) x[i] = lcg_value();
  for (int row = 0; row < ROWS; row++) {
    int entries = 1 + (int)(lcg_next() % MAX_ROW);
    row_start[row] = count;
    for (int k = 0; k < entries; k++) {
      int column = (lcg_next() % 10 < 7) ? row - 3 + (int)(lcg_next() % 7)
                                         : (int)(lcg_next() % ROWS);
      if (column < 0) column = 0;
      if (column >= ROWS) column = ROWS - 1;
      values[count] = lcg_value();
      column_offsets[count] = (uint64_t)column * sizeof(double);
      count++;
    }
  }
  row_start[ROWS] = count;
}

int main(void) {
  build();
  for (int row = 0; row < ROWS; row++) {
    size_t end = row_start[row + 1];
    vfloat64m1_t sum = __riscv_vfmv_s_f_f64m1(0.0, 1);
    for (size_t k = row_start[row]; k < end;) {
      size_t vl = set_vl_e64m2(end - k);
      vfloat64m2_t a = __riscv_vle64_v_f64m2(&values[k], vl);
      vuint64m2_t offsets = __riscv_vle64_v_u64m2(&column_offsets[k], vl);
      vfloat64m2_t xs = __riscv_vluxei64_v_f64m2(x, offsets, vl);
      vfloat64m2_t products = __riscv_vfmul_vv_f64m2(a, xs, vl);
      sum = __riscv_vfredosum_vs_f64m2_f64m1(products, sum, vl);
      k += vl;
    }
    __riscv_vse64_v_f64m1(&y[row], sum, 1);
  }
  return 0;
}
