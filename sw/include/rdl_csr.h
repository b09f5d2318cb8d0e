/* Ronda-LSU control and status registers */

#ifndef RDL_CSR_H
#define RDL_CSR_H

/* CSR addresses */
#define RDL_CSR_MDPCTL 0x7C0u
#define RDL_CSR_MDPMON 0x7C1u
#define RDL_CSR_LSUCTL 0x7C2u
#define RDL_CSR_PMPCFG0 0x3A0u
#define RDL_CSR_PMPCFG2 0x3A2u
#define RDL_CSR_PMPADDR(n) (0x3B0u + (n))

/* rdl_mdpctl fields */
#define RDL_MDPCTL_MODE_SHIFT 0u
#define RDL_MDPCTL_MODE_MASK 0x3u
#define RDL_MDPCTL_MODE_CONSERVATIVE 0u
#define RDL_MDPCTL_MODE_BASIC 1u
#define RDL_MDPCTL_MODE_AGGRESSIVE 2u
#define RDL_MDPCTL_MODE_KEEP 3u
/* Write 1 to clear the predictor table; reads 1 while the sweep runs */
#define RDL_MDPCTL_CLEAR (1u << 8)

/* rdl_mdpmon fields */
#define RDL_MDPMON_WINDOW_SHIFT 0u
#define RDL_MDPMON_WINDOW_MASK 0xFFFFu
#define RDL_MDPMON_THRESHOLD_SHIFT 16u
#define RDL_MDPMON_THRESHOLD_MASK 0xFFFFu
#define RDL_MDPMON_RESET 0x00100040u

/* rdl_lsuctl fields */
/* Load pipe enable, set at reset; while clear, no load enters pipe 2 */
#define RDL_LSUCTL_LOAD_PIPE (1u << 0)
#define RDL_LSUCTL_RESET 0x1u

/* PMP configuration byte of entry n, in pmpcfg0 (n < 8) or pmpcfg2 */
#define RDL_PMPCFG_CSR(n) ((n) < 8u ? RDL_CSR_PMPCFG0 : RDL_CSR_PMPCFG2)
#define RDL_PMPCFG_SHIFT(n) (((n) & 7u) * 8u)
#define RDL_PMPCFG_R (1u << 0)
#define RDL_PMPCFG_W (1u << 1)
#define RDL_PMPCFG_X (1u << 2)
#define RDL_PMPCFG_A_SHIFT 3u
#define RDL_PMPCFG_A_MASK 0x3u
#define RDL_PMPCFG_A_OFF 0u
#define RDL_PMPCFG_A_TOR 1u
/* NA4 is not selectable and is stored as OFF */
#define RDL_PMPCFG_A_NAPOT 3u
#define RDL_PMPCFG_L (1u << 7)

/* pmpaddr holds PA bits 39:2; the granule is 8 bytes */
#define RDL_PMPADDR_MASK 0x3FFFFFFFFFull
#define RDL_PMP_ENTRIES 16u
#define RDL_PMP_GRANULE 8u

#endif
