/* Sort-based histogram: rank-sort each group of keys, then add run lengths to the bins */
#include <riscv_vector.h>

#include "common.h"

#define KEYS 64
#define GROUP 16
#define BINS 24

static uint64_t keys[KEYS];
static uint64_t sorted[GROUP];
static uint64_t bins[BINS];

int main(void) {
  for (int i = 0; i < KEYS; i++) keys[i] = lcg_next() % (i < 32 ? 5 : BINS);

  for (int group = 0; group < KEYS; group += GROUP) {
    size_t vl = set_vl_e64m1(GROUP);
    vuint64m1_t key = __riscv_vle64_v_u64m1(&keys[group], vl);
    vuint64m1_t position = __riscv_vid_v_u64m1(vl);

    /* Rank each key among the group, ties broken by position */
    vuint64m1_t rank = __riscv_vmv_v_x_u64m1(0, vl);
    for (size_t other = 0; other < GROUP; other++) {
      vuint64m1_t pivot = __riscv_vrgather_vx_u64m1(key, other, vl);
      vbool64_t below = __riscv_vmsltu_vv_u64m1_b64(pivot, key, vl);
      vbool64_t equal = __riscv_vmseq_vv_u64m1_b64(pivot, key, vl);
      vbool64_t later = __riscv_vmsgtu_vx_u64m1_b64(position, other, vl);
      vbool64_t before = __riscv_vmor_mm_b64(below, __riscv_vmand_mm_b64(equal, later, vl), vl);
      rank = __riscv_vadd_vx_u64m1_mu(before, rank, rank, 1, vl);
    }

    /* Scatter the keys to their ranks */
    __riscv_vsuxei64_v_u64m1(sorted, __riscv_vsll_vx_u64m1(rank, 3, vl), key, vl);
    vuint64m1_t run = __riscv_vle64_v_u64m1(sorted, vl);

    /* Find the first key of every run */
    vuint64m1_t previous_index = __riscv_vsub_vx_u64m1(position, 1, vl);
    vuint64m1_t previous = __riscv_vrgather_vv_u64m1(run, previous_index, vl);
    vbool64_t head = __riscv_vmor_mm_b64(__riscv_vmsne_vv_u64m1_b64(run, previous, vl),
                                         __riscv_vmseq_vx_u64m1_b64(position, 0, vl), vl);
    size_t heads = __riscv_vcpop_m_b64(head, vl);
    vuint64m1_t head_position = __riscv_vcompress_vm_u64m1(position, head, vl);
    vuint64m1_t head_key = __riscv_vcompress_vm_u64m1(run, head, vl);

    /* Run length is the distance to the next head, or to the end of the group */
    vl = set_vl_e64m1(heads);
    vuint64m1_t next_index = __riscv_vadd_vx_u64m1(__riscv_vid_v_u64m1(vl), 1, vl);
    vuint64m1_t next = __riscv_vrgather_vv_u64m1(head_position, next_index, vl);
    vbool64_t last = __riscv_vmseq_vx_u64m1_b64(next_index, heads, vl);
    next = __riscv_vmerge_vxm_u64m1(next, GROUP, last, vl);
    vuint64m1_t length = __riscv_vsub_vv_u64m1(next, head_position, vl);

    /* Add the lengths to the bins, one scatter per group without duplicates */
    vuint64m1_t bin_offsets = __riscv_vsll_vx_u64m1(head_key, 3, vl);
    vuint64m1_t count = __riscv_vluxei64_v_u64m1(bins, bin_offsets, vl);
    __riscv_vsoxei64_v_u64m1(bins, bin_offsets, __riscv_vadd_vv_u64m1(count, length, vl), vl);
  }
  return 0;
}
