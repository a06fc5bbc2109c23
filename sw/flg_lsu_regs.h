/* Flagler-LSU registers */

#ifndef FLG_LSU_REGS_H
#define FLG_LSU_REGS_H

/* CSR addresses */
#define FLG_CSR_PMPCFG0  0x3A0u
#define FLG_CSR_PMPCFG2  0x3A2u
#define FLG_CSR_PMPADDR0 0x3B0u
#define FLG_CSR_PMPADDR(n) (FLG_CSR_PMPADDR0 + (n))
#define FLG_CSR_LSUCTRL  0x7C0u

#define FLG_PMP_ENTRIES 16u

/* pmpcfg0 holds entries 0 to 7 and pmpcfg2 entries 8 to 15, one byte each */
#define FLG_PMPCFG_SHIFT(n) (((n) % 8u) * 8u)
#define FLG_PMPCFG_MASK(n)  (0xFFull << FLG_PMPCFG_SHIFT(n))

/* pmpNcfg fields */
#define FLG_PMPCFG_R_SHIFT 0
#define FLG_PMPCFG_R_MASK  0x01u
#define FLG_PMPCFG_W_SHIFT 1
#define FLG_PMPCFG_W_MASK  0x02u
#define FLG_PMPCFG_X_SHIFT 2
#define FLG_PMPCFG_X_MASK  0x04u
#define FLG_PMPCFG_A_SHIFT 3
#define FLG_PMPCFG_A_MASK  0x18u
#define FLG_PMPCFG_L_SHIFT 7
#define FLG_PMPCFG_L_MASK  0x80u

/* pmpNcfg.A values */
#define FLG_PMP_A_OFF   0u
#define FLG_PMP_A_TOR   1u
#define FLG_PMP_A_NA4   2u
#define FLG_PMP_A_NAPOT 3u

/* pmpaddrN holds physical address bits 55:2 */
#define FLG_PMPADDR_SHIFT 0
#define FLG_PMPADDR_MASK  0x003FFFFFFFFFFFFFull

/* lsuctrl fields */
#define FLG_LSUCTRL_LOCKOUT_SHIFT    0
#define FLG_LSUCTRL_LOCKOUT_MASK     0x000000FFull
#define FLG_LSUCTRL_MDP_CLEAR_SHIFT  8
#define FLG_LSUCTRL_MDP_CLEAR_MASK   0x0000FF00ull
#define FLG_LSUCTRL_WAYPRED_EN_SHIFT 16
#define FLG_LSUCTRL_WAYPRED_EN_MASK  0x00010000ull
#define FLG_LSUCTRL_MDP_EN_SHIFT     17
#define FLG_LSUCTRL_MDP_EN_MASK      0x00020000ull

/* lsuctrl value after reset (lock-out 64 cycles, clear every 16 x 1,024 cycles, both enables set) */
#define FLG_LSUCTRL_RESET 0x00031040ull

#endif /* FLG_LSU_REGS_H */
