/* Fleecy-OoO control and status registers */
#ifndef FL_CSR_H
#define FL_CSR_H

/* Supervisor CSRs */
#define FL_CSR_SSTATUS               0x100
#define FL_CSR_SIE                   0x104
#define FL_CSR_STVEC                 0x105
#define FL_CSR_SCOUNTEREN            0x106
#define FL_CSR_SENVCFG               0x10A
#define FL_CSR_SSCRATCH              0x140
#define FL_CSR_SEPC                  0x141
#define FL_CSR_SCAUSE                0x142
#define FL_CSR_STVAL                 0x143
#define FL_CSR_SIP                   0x144
#define FL_CSR_SATP                  0x180

/* Machine CSRs */
#define FL_CSR_MSTATUS               0x300
#define FL_CSR_MISA                  0x301
#define FL_CSR_MEDELEG               0x302
#define FL_CSR_MIDELEG               0x303
#define FL_CSR_MIE                   0x304
#define FL_CSR_MTVEC                 0x305
#define FL_CSR_MCOUNTEREN            0x306
#define FL_CSR_MENVCFG               0x30A
#define FL_CSR_MCOUNTINHIBIT         0x320
#define FL_CSR_MHPMEVENT3            0x323
#define FL_CSR_MHPMEVENT31           0x33F
#define FL_CSR_MSCRATCH              0x340
#define FL_CSR_MEPC                  0x341
#define FL_CSR_MCAUSE                0x342
#define FL_CSR_MTVAL                 0x343
#define FL_CSR_MIP                   0x344
#define FL_CSR_MCYCLE                0xB00
#define FL_CSR_MINSTRET              0xB02
#define FL_CSR_MHPMCOUNTER3          0xB03
#define FL_CSR_MHPMCOUNTER31         0xB1F
#define FL_CSR_MVENDORID             0xF11
#define FL_CSR_MARCHID               0xF12
#define FL_CSR_MIMPID                0xF13
#define FL_CSR_MHARTID               0xF14
#define FL_CSR_MCONFIGPTR            0xF15

/* Unprivileged counters */
#define FL_CSR_CYCLE                 0xC00
#define FL_CSR_TIME                  0xC01
#define FL_CSR_INSTRET               0xC02
#define FL_CSR_HPMCOUNTER3           0xC03
#define FL_CSR_HPMCOUNTER31          0xC1F

/* mstatus fields */
#define FL_MSTATUS_SIE               (1ull << 1)
#define FL_MSTATUS_MIE               (1ull << 3)
#define FL_MSTATUS_SPIE              (1ull << 5)
#define FL_MSTATUS_MPIE              (1ull << 7)
#define FL_MSTATUS_SPP               (1ull << 8)
#define FL_MSTATUS_MPP               (3ull << 11)
#define FL_MSTATUS_MPRV              (1ull << 17)
#define FL_MSTATUS_SUM               (1ull << 18)
#define FL_MSTATUS_MXR               (1ull << 19)
#define FL_MSTATUS_TVM               (1ull << 20)
#define FL_MSTATUS_TW                (1ull << 21)
#define FL_MSTATUS_TSR               (1ull << 22)
#define FL_MSTATUS_UXL               (3ull << 32)
#define FL_MSTATUS_SXL               (3ull << 34)

/* Writable bits */
#define FL_MSTATUS_WRITE_MASK        0x00000000007E19AAull
#define FL_SSTATUS_WRITE_MASK        0x00000000000C0122ull
#define FL_MEDELEG_WRITE_MASK        0x000000000000B3FFull
#define FL_MIDELEG_WRITE_MASK        0x0000000000000222ull
#define FL_MIE_WRITE_MASK            0x0000000000000AAAull
#define FL_MIP_WRITE_MASK            0x0000000000000222ull
#define FL_MCOUNTINHIBIT_WRITE_MASK  0x0000000000000005ull

/* Interrupt bits of mip and mie */
#define FL_IRQ_SSI                   (1ull << 1)
#define FL_IRQ_MSI                   (1ull << 3)
#define FL_IRQ_STI                   (1ull << 5)
#define FL_IRQ_MTI                   (1ull << 7)
#define FL_IRQ_SEI                   (1ull << 9)
#define FL_IRQ_MEI                   (1ull << 11)

/* mtvec and stvec modes */
#define FL_TVEC_DIRECT               0x0
#define FL_TVEC_VECTORED             0x1

/* satp modes that a write may select */
#define FL_SATP_MODE_BARE            0x0
#define FL_SATP_MODE_SV39            0x8
#define FL_SATP_MODE_SV48            0x9
#define FL_SATP_MODE_SHIFT           60
#define FL_SATP_ASID_SHIFT           44

/* misa of the hart: RV64 with A, C, I, M, S and U */
#define FL_MISA_VALUE                ((2ull << 62) | (1ull << 0) | (1ull << 2) | (1ull << 8) | (1ull << 12) | (1ull << 18) | (1ull << 20))

#endif
