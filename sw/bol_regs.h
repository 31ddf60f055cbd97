/* ========================================================================== */
/* bol_regs.h : register map for software                                     */
/* ========================================================================== */
#ifndef BOL_REGS_H
#define BOL_REGS_H

/* -------------------------------------------------------------------------- */
/* Address fields                                                             */
/* -------------------------------------------------------------------------- */
#define BOL_APB_AW                24
#define BOL_ADR_SEL_LSB           21
#define BOL_ADR_TBL_LSB           17
#define BOL_SEL_GLOBAL            4u
#define BOL_SEL_BCAST             7u

#define BOL_REG_ADDR(sel, off)    (((unsigned)(sel) << BOL_ADR_SEL_LSB) | (unsigned)(off))
#define BOL_CH_REG(ch, off)       BOL_REG_ADDR((ch), (off))
#define BOL_GLOBAL_REG(off)       BOL_REG_ADDR(BOL_SEL_GLOBAL, (off))
#define BOL_TBL_ADDR(sel, id, w)  (((unsigned)(sel) << BOL_ADR_SEL_LSB) | \
                                   ((unsigned)(id) << BOL_ADR_TBL_LSB) | ((unsigned)(w) << 2))
#define BOL_CH_TBL(ch, id, w)     BOL_TBL_ADDR((ch), (id), (w))
#define BOL_BCAST_TBL(id, w)      BOL_TBL_ADDR(BOL_SEL_BCAST, (id), (w))

#define BOL_FIELD_GET(v, f)       (((v) & f##_MASK) >> f##_SHIFT)
#define BOL_FIELD_SET(f, x)       (((unsigned)(x) << f##_SHIFT) & f##_MASK)

/* -------------------------------------------------------------------------- */
/* Global registers                                                           */
/* -------------------------------------------------------------------------- */
#define BOL_G_ID                  0x000u
#define BOL_G_PARAM               0x004u
#define BOL_G_IRQ                 0x008u
#define BOL_G_FFT_STAT            0x00Cu
#define BOL_G_SCRATCH             0x010u
#define BOL_ID                    0x424F4C44u

#define BOL_G_CIR_CTRL            0x020u
#define BOL_G_CIR_STAT            0x024u
#define BOL_G_CIR_TAG             0x028u
#define BOL_G_CIR_WOFF            0x02Cu
#define BOL_G_CIR_EXP2            0x014u
#define BOL_G_CON_CTRL            0x030u
#define BOL_G_CON_K0              0x034u
#define BOL_G_CON_STAT            0x038u
#define BOL_G_CON_TAG             0x03Cu

#define BOL_G_PARAM_NCH_SHIFT     0
#define BOL_G_PARAM_NCH_MASK      0x000000FFu
#define BOL_G_PARAM_LOG2_SHIFT    8
#define BOL_G_PARAM_LOG2_MASK     0x0000FF00u
#define BOL_G_PARAM_ADC_W_SHIFT   16
#define BOL_G_PARAM_ADC_W_MASK    0x00FF0000u

/* -------------------------------------------------------------------------- */
/* Captures                                                                   */
/* -------------------------------------------------------------------------- */
#define BOL_CAP_ARM_LSB           0
#define BOL_CAP_CONT_LSB          1
#define BOL_CAP_CH_LSB            2
#define BOL_CON_TYPE_LSB          4
#define BOL_CON_ALL_LSB           7
#define BOL_CON_FRM_LSB           8
#define BOL_CON_SYM_LSB           16
#define BOL_CON_MFRM_LSB          28
#define BOL_CON_MSYM_LSB          29
#define BOL_CAP_ARMED_LSB         0
#define BOL_CAP_BUSY_LSB          1
#define BOL_CAP_DONE_LSB          2
#define BOL_CAP_CUT_LSB           3
#define BOL_CAP_OVW_LSB           4
#define BOL_CAP_SEQ_LSB           8
#define BOL_CAP_COUNT_LSB         16
#define BOL_CAP_TAG_FRM_LSB       0
#define BOL_CAP_TAG_SYM_LSB       8
#define BOL_CIR_TAG_LOG2_LSB      20
#define BOL_CIR_TAG_EXP_LSB       24
#define BOL_CON_TAG_STYPE_LSB     20

#define BOL_CAP_ARM               0x00000001u
#define BOL_CAP_CONT              0x00000002u
#define BOL_CAP_CH(ch)            (((unsigned)(ch) & 3u) << BOL_CAP_CH_LSB)
#define BOL_CON_TYPE(t)           (((unsigned)(t) & 7u) << BOL_CON_TYPE_LSB)
#define BOL_CON_ALL               0x00000080u
#define BOL_CON_FRM(f)            (((unsigned)(f) & 0xFFu) << BOL_CON_FRM_LSB)
#define BOL_CON_SYM(l)            (((unsigned)(l) & 0xFFFu) << BOL_CON_SYM_LSB)
#define BOL_CON_MFRM              0x10000000u
#define BOL_CON_MSYM              0x20000000u
#define BOL_CAP_STAT_ARMED        0x00000001u
#define BOL_CAP_STAT_BUSY         0x00000002u
#define BOL_CAP_STAT_DONE         0x00000004u
#define BOL_CAP_STAT_CUT          0x00000008u
#define BOL_CAP_SEQ(stat)         (((unsigned)(stat) >> BOL_CAP_SEQ_LSB) & 0xFFu)
#define BOL_CAP_COUNT(stat)       (((unsigned)(stat) >> BOL_CAP_COUNT_LSB) & 0xFFFFu)
#define BOL_CIR_CAP_WORDS(log2)   (1u << ((log2) - 1))
#define BOL_CON_CAP_WORDS(log2)   (1u << ((log2) - 1))

/* -------------------------------------------------------------------------- */
/* Channel frame configuration, pending copy                                  */
/* -------------------------------------------------------------------------- */
#define BOL_C_CFG_MODE            0x000u
#define BOL_C_CFG_GUARD           0x004u
#define BOL_C_CFG_PILOT           0x008u
#define BOL_C_CFG_FRAME           0x00Cu
#define BOL_C_CFG_KTOT            0x010u
#define BOL_C_CFG_FEF             0x014u
#define BOL_C_CFG_AMP0            0x018u
#define BOL_C_CFG_AMP1            0x01Cu
#define BOL_C_CFG_SEED            0x020u
#define BOL_C_CFG_CELLS           0x024u
#define BOL_C_CFG_P2              0x028u
#define BOL_C_CFG_NOISE           0x02Cu
#define BOL_CFG_NREG              12

/* Each field: _REG register, _SHIFT position in it, _W width, _MASK. */
#define BOL_CFG_DVBT_REG          BOL_C_CFG_MODE
#define BOL_CFG_DVBT_SHIFT        0
#define BOL_CFG_DVBT_MASK         0x00000001u
#define BOL_CFG_LOG2_REG          BOL_C_CFG_MODE
#define BOL_CFG_LOG2_SHIFT        1
#define BOL_CFG_LOG2_W            4
#define BOL_CFG_LOG2_MASK         0x0000001Eu
#define BOL_CFG_EXT_REG           BOL_C_CFG_MODE
#define BOL_CFG_EXT_SHIFT         5
#define BOL_CFG_EXT_MASK          0x00000020u
#define BOL_CFG_MISO_REG          BOL_C_CFG_MODE
#define BOL_CFG_MISO_SHIFT        6
#define BOL_CFG_MISO_MASK         0x00000040u
#define BOL_CFG_CONST_REG         BOL_C_CFG_MODE
#define BOL_CFG_CONST_SHIFT       7
#define BOL_CFG_CONST_W           2
#define BOL_CFG_CONST_MASK        0x00000180u
#define BOL_CFG_CAUSAL_REG        BOL_C_CFG_MODE
#define BOL_CFG_CAUSAL_SHIFT      9
#define BOL_CFG_CAUSAL_MASK       0x00000200u
#define BOL_CFG_WBANK_REG         BOL_C_CFG_MODE
#define BOL_CFG_WBANK_SHIFT       10
#define BOL_CFG_WBANK_W           3
#define BOL_CFG_WBANK_MASK        0x00001C00u
#define BOL_CFG_ALPHA_REG         BOL_C_CFG_MODE
#define BOL_CFG_ALPHA_SHIFT       13
#define BOL_CFG_ALPHA_W           4
#define BOL_CFG_ALPHA_MASK        0x0001E000u
#define BOL_CFG_FC_REG            BOL_C_CFG_MODE
#define BOL_CFG_FC_SHIFT          17
#define BOL_CFG_FC_MASK           0x00020000u
#define BOL_CFG_RT_REG            BOL_C_CFG_MODE
#define BOL_CFG_RT_SHIFT          18
#define BOL_CFG_RT_MASK           0x00040000u
#define BOL_CFG_GI_REG            BOL_C_CFG_GUARD
#define BOL_CFG_GI_SHIFT          0
#define BOL_CFG_GI_W              13
#define BOL_CFG_GI_MASK           0x00001FFFu
#define BOL_CFG_DX_REG            BOL_C_CFG_PILOT
#define BOL_CFG_DX_SHIFT          0
#define BOL_CFG_DX_W              6
#define BOL_CFG_DX_MASK           0x0000003Fu
#define BOL_CFG_DY_REG            BOL_C_CFG_PILOT
#define BOL_CFG_DY_SHIFT          6
#define BOL_CFG_DY_W              5
#define BOL_CFG_DY_MASK           0x000007C0u
#define BOL_CFG_P2DX_REG          BOL_C_CFG_PILOT
#define BOL_CFG_P2DX_SHIFT        11
#define BOL_CFG_P2DX_W            4
#define BOL_CFG_P2DX_MASK         0x00007800u
#define BOL_CFG_LDATA_REG         BOL_C_CFG_FRAME
#define BOL_CFG_LDATA_SHIFT       0
#define BOL_CFG_LDATA_W           12
#define BOL_CFG_LDATA_MASK        0x00000FFFu
#define BOL_CFG_NP2_REG           BOL_C_CFG_FRAME
#define BOL_CFG_NP2_SHIFT         12
#define BOL_CFG_NP2_W             5
#define BOL_CFG_NP2_MASK          0x0001F000u
#define BOL_CFG_FEFINT_REG        BOL_C_CFG_FRAME
#define BOL_CFG_FEFINT_SHIFT      24
#define BOL_CFG_FEFINT_W          8
#define BOL_CFG_FEFINT_MASK       0xFF000000u
#define BOL_CFG_KTOT_REG          BOL_C_CFG_KTOT
#define BOL_CFG_KTOT_SHIFT        0
#define BOL_CFG_KTOT_W            15
#define BOL_CFG_KTOT_MASK         0x00007FFFu
#define BOL_CFG_FEFLEN_REG        BOL_C_CFG_FEF
#define BOL_CFG_FEFLEN_SHIFT      0
#define BOL_CFG_FEFLEN_W          24
#define BOL_CFG_FEFLEN_MASK       0x00FFFFFFu
#define BOL_CFG_AMP_W             16
#define BOL_CFG_ASP_REG           BOL_C_CFG_AMP0
#define BOL_CFG_ASP_SHIFT         0
#define BOL_CFG_ASP_MASK          0x0000FFFFu
#define BOL_CFG_ACP_REG           BOL_C_CFG_AMP0
#define BOL_CFG_ACP_SHIFT         16
#define BOL_CFG_ACP_MASK          0xFFFF0000u
#define BOL_CFG_AP2_REG           BOL_C_CFG_AMP1
#define BOL_CFG_AP2_SHIFT         0
#define BOL_CFG_AP2_MASK          0x0000FFFFu
#define BOL_CFG_AFC_REG           BOL_C_CFG_AMP1
#define BOL_CFG_AFC_SHIFT         16
#define BOL_CFG_AFC_MASK          0xFFFF0000u
#define BOL_CFG_SEED_REG          BOL_C_CFG_SEED
#define BOL_CFG_SEED_SHIFT        0
#define BOL_CFG_SEED_W            11
#define BOL_CFG_SEED_MASK         0x000007FFu
#define BOL_CFG_CIDX_W            15
#define BOL_CFG_CDATA_REG         BOL_C_CFG_CELLS
#define BOL_CFG_CDATA_SHIFT       0
#define BOL_CFG_CDATA_MASK        0x00007FFFu
#define BOL_CFG_CFC_REG           BOL_C_CFG_CELLS
#define BOL_CFG_CFC_SHIFT         16
#define BOL_CFG_CFC_MASK          0x7FFF0000u
#define BOL_CFG_CP2_REG           BOL_C_CFG_P2
#define BOL_CFG_CP2_SHIFT         0
#define BOL_CFG_CP2_MASK          0x00007FFFu
#define BOL_CFG_NF_W              16
#define BOL_CFG_NFDATA_REG        BOL_C_CFG_NOISE
#define BOL_CFG_NFDATA_SHIFT      0
#define BOL_CFG_NFDATA_MASK       0x0000FFFFu
#define BOL_CFG_NFP2_REG          BOL_C_CFG_NOISE
#define BOL_CFG_NFP2_SHIFT        16
#define BOL_CFG_NFP2_MASK         0xFFFF0000u

/* -------------------------------------------------------------------------- */
/* Channel control registers                                                  */
/* -------------------------------------------------------------------------- */
#define BOL_C_CTRL                0x040u
#define BOL_C_COMMIT              0x044u
#define BOL_C_NOMF_LO             0x048u
#define BOL_C_NOMF_HI             0x04Cu
#define BOL_C_NOMT_LO             0x050u
#define BOL_C_NOMT_HI             0x054u
#define BOL_C_P1SP_LO             0x058u
#define BOL_C_P1SP_HI             0x05Cu
#define BOL_C_CPS                 0x060u
#define BOL_C_AGC                 0x064u
#define BOL_C_FELOOP              0x068u
#define BOL_C_P1DET               0x06Cu
#define BOL_C_P1DEC               0x070u
#define BOL_C_GIHYP0              0x074u
#define BOL_C_GIHYP(n)            (BOL_C_GIHYP0 + 4u * (unsigned)(n))
#define BOL_C_GICFG               0x094u
#define BOL_C_WIN                 0x098u
#define BOL_C_TRK0                0x09Cu
#define BOL_C_TRK1                0x0A0u
#define BOL_C_TOUT                0x0A4u
#define BOL_C_LOSS                0x0A8u
#define BOL_C_MERCFG              0x0ACu
#define BOL_C_EQCFG               0x0B0u
#define BOL_C_IRQEN               0x0B4u
#define BOL_C_IRQST               0x0B8u
#define BOL_C_TALIGN              0x0BCu
#define BOL_CTL_BASE              0x040u
#define BOL_CTL_NREG              32

#define BOL_CTRL_RUN              0x00000001u
#define BOL_CTRL_RESTART          0x00000002u
#define BOL_COMMIT_GO             0x00000001u

#define BOL_CTL_RUN_REG           BOL_C_CTRL
#define BOL_CTL_RUN_SHIFT         0
#define BOL_CTL_NOMF_REG          BOL_C_NOMF_LO
#define BOL_CTL_NOMF_SHIFT        0
#define BOL_CTL_NOMT_REG          BOL_C_NOMT_LO
#define BOL_CTL_NOMT_SHIFT        0
#define BOL_CTL_P1SP_REG          BOL_C_P1SP_LO
#define BOL_CTL_P1SP_SHIFT        0
#define BOL_CTL_CPS_REG           BOL_C_CPS
#define BOL_CTL_CPS_SHIFT         0
#define BOL_CTL_CPS_W             16
#define BOL_CTL_AGC_TGT_REG       BOL_C_AGC
#define BOL_CTL_AGC_TGT_SHIFT     0
#define BOL_CTL_AGC_FAST_REG      BOL_C_AGC
#define BOL_CTL_AGC_FAST_SHIFT    16
#define BOL_CTL_AGC_SLOW_REG      BOL_C_AGC
#define BOL_CTL_AGC_SLOW_SHIFT    20
#define BOL_CTL_DC_SH_REG         BOL_C_FELOOP
#define BOL_CTL_DC_SH_SHIFT       0
#define BOL_CTL_IQ_SH_REG         BOL_C_FELOOP
#define BOL_CTL_IQ_SH_SHIFT       4
#define BOL_CTL_IQ_EN_REG         BOL_C_FELOOP
#define BOL_CTL_IQ_EN_SHIFT       8
#define BOL_CTL_DC_EN_REG         BOL_C_FELOOP
#define BOL_CTL_DC_EN_SHIFT       9
#define BOL_CTL_P1THR_REG         BOL_C_P1DET
#define BOL_CTL_P1THR_SHIFT       0
#define BOL_CTL_P1FRAC_REG        BOL_C_P1DET
#define BOL_CTL_P1FRAC_SHIFT      16
#define BOL_CTL_P1LIM_REG         BOL_C_P1DET
#define BOL_CTL_P1LIM_SHIFT       24
#define BOL_CTL_P1Q_REG           BOL_C_P1DEC
#define BOL_CTL_P1Q_SHIFT         0
#define BOL_CTL_GIHYP_REG         BOL_C_GIHYP0
#define BOL_CTL_GIHYP_SHIFT       0
#define BOL_CTL_GIHYP_LEN_MASK    0x00001FFFu
#define BOL_CTL_GIHYP_LOG2_SHIFT  13
#define BOL_CTL_GIHYP_LOG2_MASK   0x0001E000u
#define BOL_CTL_GIN_REG           BOL_C_GICFG
#define BOL_CTL_GIN_SHIFT         0
#define BOL_CTL_GITHR_REG         BOL_C_GICFG
#define BOL_CTL_GITHR_SHIFT       4
#define BOL_CTL_GIAVG_REG         BOL_C_GICFG
#define BOL_CTL_GIAVG_SHIFT       16
#define BOL_CTL_WADV_REG          BOL_C_WIN
#define BOL_CTL_WADV_SHIFT        0
#define BOL_CTL_CCEN_REG          BOL_C_WIN
#define BOL_CTL_CCEN_SHIFT        16
#define BOL_CTL_CCSH_REG          BOL_C_WIN
#define BOL_CTL_CCSH_SHIFT        20
#define BOL_CTL_TRK_REG           BOL_C_TRK0
#define BOL_CTL_TRK_SHIFT         0
#define BOL_CTL_SH_W              5
#define BOL_CTL_FLL_KP_REG        BOL_C_TRK0
#define BOL_CTL_FLL_KP_SHIFT      0
#define BOL_CTL_FLL_KI_REG        BOL_C_TRK0
#define BOL_CTL_FLL_KI_SHIFT      5
#define BOL_CTL_SCO_KP_REG        BOL_C_TRK0
#define BOL_CTL_SCO_KP_SHIFT      10
#define BOL_CTL_SCO_KI_REG        BOL_C_TRK0
#define BOL_CTL_SCO_KI_SHIFT      15
#define BOL_CTL_CPRNG_REG         BOL_C_TRK0
#define BOL_CTL_CPRNG_SHIFT       20
#define BOL_CTL_CPDIST_REG        BOL_C_TRK1
#define BOL_CTL_CPDIST_SHIFT      0
#define BOL_CTL_CPCOL_REG         BOL_C_TRK1
#define BOL_CTL_CPCOL_SHIFT       8
#define BOL_CTL_TOUT_P1_REG       BOL_C_TOUT
#define BOL_CTL_TOUT_P1_SHIFT     0
#define BOL_CTL_TOUT_LOCK_REG     BOL_C_TOUT
#define BOL_CTL_TOUT_LOCK_SHIFT   16
#define BOL_CTL_LOSS_REG          BOL_C_LOSS
#define BOL_CTL_LOSS_SHIFT        0
#define BOL_CTL_MERN_REG          BOL_C_MERCFG
#define BOL_CTL_MERN_SHIFT        0
#define BOL_CTL_NVSH_REG          BOL_C_EQCFG
#define BOL_CTL_NVSH_SHIFT        0
#define BOL_CTL_TALIGN_SYM_REG    BOL_C_TALIGN
#define BOL_CTL_TALIGN_SYM_SHIFT  0
#define BOL_CTL_TALIGN_SYM_MASK   0x00000FFFu
#define BOL_CTL_TALIGN_FRM_REG    BOL_C_TALIGN
#define BOL_CTL_TALIGN_FRM_SHIFT  12
#define BOL_CTL_TALIGN_FRM_MASK   0x000FF000u
#define BOL_CTL_TALIGN_POS_REG    BOL_C_TALIGN
#define BOL_CTL_TALIGN_POS_SHIFT  20
#define BOL_CTL_TALIGN_POS_MASK   0x7FF00000u
#define BOL_CTL_TALIGN_POS_W      11
#define BOL_CTL_TALIGN_SEQ_REG    BOL_C_TALIGN
#define BOL_CTL_TALIGN_SEQ_SHIFT  31
#define BOL_CTL_TALIGN_SEQ_MASK   0x80000000u

/* -------------------------------------------------------------------------- */
/* Channel status                                                             */
/* -------------------------------------------------------------------------- */
#define BOL_C_ST_STATE            0x0C0u
#define BOL_C_ST_EVCNT            0x0E0u
#define BOL_C_ST_UNIT             0x100u
#define BOL_C_ST_EVCNT_WORD(ev)   (BOL_C_ST_EVCNT + 4u * ((unsigned)(ev) / 2u))
#define BOL_C_ST_EVCNT_SHIFT(ev)  (16u * ((unsigned)(ev) % 2u))
#define BOL_C_ST_UNIT_WORD(u, w)  (BOL_C_ST_UNIT + 8u * (unsigned)(u) + 4u * (unsigned)(w))

#define BOL_ST_STATE_CTL_MASK     0x000000FFu
#define BOL_ST_STATE_CUR          0x00000100u
#define BOL_ST_STATE_BUSY0        0x00000200u
#define BOL_ST_STATE_BUSY1        0x00000400u
#define BOL_ST_STATE_COMMIT       0x00000800u
#define BOL_ST_STATE_ACQ          0x00001000u
#define BOL_ST_STATE_TBL_OPEN     0x00002000u
#define BOL_ST_STATE_TOUT_SHIFT   16
#define BOL_ST_STATE_TOUT_MASK    0xFFFF0000u

#define BOL_ST_ADC                0
#define BOL_ST_RSMP               1
#define BOL_ST_P1                 2
#define BOL_ST_GI                 3
#define BOL_ST_TRK                4
#define BOL_ST_CHEST              5
#define BOL_ST_EQ                 6
#define BOL_ST_CTL                7
#define BOL_ST_NUNIT              8

/* -------------------------------------------------------------------------- */
/* Events and interrupts                                                      */
/* -------------------------------------------------------------------------- */
#define BOL_EV_W                  16
#define BOL_EV_P1_FOUND           0
#define BOL_EV_P1_MISS            1
#define BOL_EV_GI_FOUND           2
#define BOL_EV_LOCK               3
#define BOL_EV_LOSS               4
#define BOL_EV_TIMEOUT            5
#define BOL_EV_FEF                6
#define BOL_EV_OVERRUN            7
#define BOL_EV_DEADLINE           8
#define BOL_EV_DISCONT            9
#define BOL_EV_FIFO_OVF           10
#define BOL_EV_P1_BAD             11
#define BOL_EV_CFG_LOAD           12
#define BOL_EV_CP_FOUND           13
#define BOL_EV_L1_READY           14
#define BOL_EV_SIG_LOSS           15
#define BOL_IRQ_TBL_TIMEOUT       16
#define BOL_IRQ_CIR_DONE          17
#define BOL_IRQ_CON_DONE          18
#define BOL_IRQ_MASK              0x0007FFFFu

/* -------------------------------------------------------------------------- */
/* Tables                                                                     */
/* -------------------------------------------------------------------------- */
#define BOL_TBL_ID_W              4
#define BOL_TBL_ADDR_W            15
#define BOL_TBL_P1_MAP            1u
#define BOL_TBL_S12               2u
#define BOL_TBL_P1_SCR            3u
#define BOL_TBL_CFLAG             4u
#define BOL_TBL_PN                5u
#define BOL_TBL_WIENER            6u
#define BOL_TBL_CHFILT            7u
#define BOL_TBL_MER               8u
#define BOL_TBL_CIR_CAP           9u
#define BOL_TBL_CON_CAP           10u
#define BOL_TBL_CPL               11u
#define BOL_TBL_WAIT_MAX          64

#define BOL_CF_RT                 1
#define BOL_CF_TPS                2
#define BOL_CPL_W                 16
#define BOL_CPL_END_BIT           15
#define BOL_CFLAG_WORD(k)         ((unsigned)(k) / 8u)
#define BOL_CFLAG_SHIFT(k)        (4u * ((unsigned)(k) % 8u))
#define BOL_WIENER_WORD(b, p, t)  (256u * (unsigned)(b) + 8u * (unsigned)(p) + (unsigned)(t))

/* -------------------------------------------------------------------------- */
/* Output stream fields                                                       */
/* -------------------------------------------------------------------------- */
#define BOL_OUT_DATA_W            48
#define BOL_OUT_I_LSB             0
#define BOL_OUT_Q_LSB             16
#define BOL_OUT_CSI_LSB           32
#define BOL_OUT_USER_W            48
#define BOL_OU_CIDX_LSB           0
#define BOL_OU_SYM_LSB            15
#define BOL_OU_STYPE_LSB          27
#define BOL_OU_FRM_LSB            30
#define BOL_OU_DISC_LSB           38
#define BOL_OU_MISO_LSB           39
#define BOL_OU_INVALID_LSB        40
#define BOL_OU_SPLIT_LSB          41

#define BOL_STYPE_P1              0
#define BOL_STYPE_P2              1
#define BOL_STYPE_DATA            2
#define BOL_STYPE_FC              3
#define BOL_STYPE_TDATA           4
#define BOL_STYPE_CIR             5
#define BOL_STYPE_PROBE           6  /* window probe, never on a port */

#endif
