/* Sphene-VPU configuration registers */

#ifndef SPH_VPU_REGS_H
#define SPH_VPU_REGS_H

/* Global registers */
#define SPH_VPU_ID                         0x000u
#define SPH_VPU_ID_VALUE                   0x53504856u

#define SPH_VPU_BUILD                      0x004u
#define SPH_VPU_BUILD_CONTEXTS_SHIFT       0u
#define SPH_VPU_BUILD_CONTEXTS_MASK        0x0000000Fu
#define SPH_VPU_BUILD_LANE_GROUPS_SHIFT    4u
#define SPH_VPU_BUILD_LANE_GROUPS_MASK     0x000000F0u
#define SPH_VPU_BUILD_LANES_SHIFT          8u
#define SPH_VPU_BUILD_LANES_MASK           0x00000F00u
#define SPH_VPU_BUILD_PORTS_SHIFT          12u
#define SPH_VPU_BUILD_PORTS_MASK           0x0000F000u
#define SPH_VPU_BUILD_VLEN_SHIFT           16u
#define SPH_VPU_BUILD_VLEN_MASK            0xFFFF0000u
#define SPH_VPU_BUILD_LARGE_VALUE          0x10002444u
#define SPH_VPU_BUILD_SMALL_VALUE          0x04001222u

#define SPH_VPU_IRQ_STATUS                 0x008u
#define SPH_VPU_IRQ_STATUS_RESET           0x00000000u

/* Context blocks */
#define SPH_VPU_CTX_BASE                   0x100u
#define SPH_VPU_CTX_STRIDE                 0x080u
#define SPH_VPU_CTX(c,                     reg)            (SPH_VPU_CTX_BASE + SPH_VPU_CTX_STRIDE * (c) + (reg))

/* Context registers, offsets within a block */
#define SPH_VPU_CTRL                       0x00u
#define SPH_VPU_CTRL_ENABLE                0x00000001u
#define SPH_VPU_CTRL_IRQ_ENABLE            0x00000002u
#define SPH_VPU_CTRL_RESET                 0x00000000u

#define SPH_VPU_ARB                        0x04u
#define SPH_VPU_ARB_WEIGHT_SHIFT           0u
#define SPH_VPU_ARB_WEIGHT_MASK            0x0000000Fu
#define SPH_VPU_ARB_BURST_SHIFT            8u
#define SPH_VPU_ARB_BURST_MASK             0x0000FF00u
#define SPH_VPU_ARB_RESET                  0x00002001u

#define SPH_VPU_WIN_BASE_LO                0x08u
#define SPH_VPU_WIN_BASE_HI                0x0Cu
#define SPH_VPU_WIN_BOUND_LO               0x10u
#define SPH_VPU_WIN_BOUND_HI               0x14u
#define SPH_VPU_WIN_HI_MASK                0x0000FFFFu
#define SPH_VPU_WIN_RESET                  0x00000000u

#define SPH_VPU_PREG                       0x18u
#define SPH_VPU_PREG_CAP_SHIFT             0u
#define SPH_VPU_PREG_CAP_MASK              0x0000003Fu
#define SPH_VPU_PREG_LARGE_RESET           0x00000010u
#define SPH_VPU_PREG_SMALL_RESET           0x00000020u

#define SPH_VPU_RS                         0x1Cu
#define SPH_VPU_RS_MIN_SHIFT               0u
#define SPH_VPU_RS_MIN_MASK                0x0000001Fu
#define SPH_VPU_RS_CAP_SHIFT               8u
#define SPH_VPU_RS_CAP_MASK                0x00001F00u
#define SPH_VPU_RS_LARGE_RESET             0x00000802u
#define SPH_VPU_RS_SMALL_RESET             0x00000C02u

#define SPH_VPU_RDTRK                      0x20u
#define SPH_VPU_RDTRK_MIN_SHIFT            0u
#define SPH_VPU_RDTRK_MIN_MASK             0x000000FFu
#define SPH_VPU_RDTRK_CAP_SHIFT            8u
#define SPH_VPU_RDTRK_CAP_MASK             0x0000FF00u
#define SPH_VPU_RDTRK_LARGE_RESET          0x00006008u
#define SPH_VPU_RDTRK_SMALL_RESET          0x00003008u

#define SPH_VPU_WRTRK                      0x24u
#define SPH_VPU_WRTRK_MIN_SHIFT            0u
#define SPH_VPU_WRTRK_MIN_MASK             0x0000007Fu
#define SPH_VPU_WRTRK_CAP_SHIFT            8u
#define SPH_VPU_WRTRK_CAP_MASK             0x00007F00u
#define SPH_VPU_WRTRK_LARGE_RESET          0x00003004u
#define SPH_VPU_WRTRK_SMALL_RESET          0x00001804u

#define SPH_VPU_SDB                        0x28u
#define SPH_VPU_SDB_MIN_SHIFT              0u
#define SPH_VPU_SDB_MIN_MASK               0x0000001Fu
#define SPH_VPU_SDB_CAP_SHIFT              8u
#define SPH_VPU_SDB_CAP_MASK               0x00001F00u
#define SPH_VPU_SDB_LARGE_RESET            0x00001D03u
#define SPH_VPU_SDB_SMALL_RESET            0x00000503u

#define SPH_VPU_ELEMOPS_LO                 0x30u
#define SPH_VPU_ELEMOPS_HI                 0x34u
#define SPH_VPU_DSTALL                     0x38u
#define SPH_VPU_MSTALL                     0x3Cu
#define SPH_VPU_COUNTER_RESET              0x00000000u

#define SPH_VPU_ERR_STATUS                 0x40u
#define SPH_VPU_ERR_STATUS_STORE           0x00000001u
#define SPH_VPU_ERR_STATUS_RESET           0x00000000u

#define SPH_VPU_ERR_ADDR_LO                0x44u
#define SPH_VPU_ERR_ADDR_HI                0x48u
#define SPH_VPU_ERR_ADDR_HI_MASK           0x0000FFFFu
#define SPH_VPU_ERR_ADDR_RESET             0x00000000u

#define SPH_VPU_STATUS                     0x4Cu
#define SPH_VPU_STATUS_BUSY                0x00000001u
#define SPH_VPU_STATUS_RESET               0x00000000u

/* Limits checked on writes of minimums */
#define SPH_VPU_RDTRK_MIN_FLOOR            8u
#define SPH_VPU_SDB_MIN_FLOOR              3u

#endif /* SPH_VPU_REGS_H */
