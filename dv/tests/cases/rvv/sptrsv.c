/* Sparse lower-triangular solve, CSR, one row at a time */
#include <riscv_vector.h>

#include "common.h"

#define ROWS 32
#define MAX_ROW 12

static double values[ROWS * MAX_ROW];
static uint64_t column_offsets[ROWS * MAX_ROW];
static uint32_t row_start[ROWS + 1];
static double diagonal[ROWS];
static double b[ROWS];
static double x[ROWS];

/* Build strictly lower entries and a dominant diagonal */
static void build(void) {
  uint32_t count = 0;
  for (int row = 0; row < ROWS; row++) {
    int entries = row == 0 ? 0 : (int)(lcg_next() % (row < MAX_ROW ? row + 1 : MAX_ROW));
    row_start[row] = count;
    for (int k = 0; k < entries; k++) {
      int column = (int)(lcg_next() % row);
      values[count] = lcg_value() / 16.0;
      column_offsets[count] = (uint64_t)column * sizeof(double);
      count++;
    }
    diagonal[row] = 4.0 + (double)(lcg_next() % 8);
    b[row] = lcg_value();
  }
  row_start[ROWS] = count;
}

int main(void) {
  build();
  for (int row = 0; row < ROWS; row++) {
    size_t end = row_start[row + 1];
    double partial = 0.0;
    for (size_t k = row_start[row]; k < end;) {
      size_t vl = set_vl_e64m1(end - k);
      vfloat64m1_t a = __riscv_vle64_v_f64m1(&values[k], vl);
      vuint64m1_t offsets = __riscv_vle64_v_u64m1(&column_offsets[k], vl);
      vfloat64m1_t xs = __riscv_vluxei64_v_f64m1(x, offsets, vl);
      vfloat64m1_t products = __riscv_vfmul_vv_f64m1(a, xs, vl);
      vfloat64m1_t start = __riscv_vfmv_s_f_f64m1(partial, 1);
      partial = __riscv_vfmv_f_s_f64m1_f64(__riscv_vfredosum_vs_f64m1_f64m1(products, start, vl));
      k += vl;
    }

    /* Divide on the core, then write x through the vector unit so that later gathers see it */
    double value = (b[row] - partial) / diagonal[row];
    __riscv_vse64_v_f64m1(&x[row], __riscv_vfmv_s_f_f64m1(value, 1), 1);
  }
  return 0;
}
