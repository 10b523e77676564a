#include <stdio.h>

#include "../../../sw/include/mrc_regs.h"

/* LAYOUT CHECKS */
_Static_assert(MRC_INITQP_THRESH(2, 4) == 0x0078u, "last threshold address");
_Static_assert(MRC_INITQP_QP(5) == 0x0094u, "last initial QP address");
_Static_assert(MRC_DEF_LOG2_XI1(4) == 0x00E8u, "last level model address");
_Static_assert(MRC_CTX_DBG_DATA(7) == 0x013Cu, "last debug data address");
_Static_assert(MRC_STREAM_BASE(63) == 0x3F80u, "last stream base");
_Static_assert(MRC_LEDGER_INFLIGHT(0) - MRC_STREAM_BASE(0) == 0x6Cu, "last stream register");

enum { CHECK_VALUE, CHECK_MAPPED, CHECK_UNMAPPED };

typedef struct {
    uint32_t address;
    uint32_t reset_value;
    int kind;
    const char *name;
    int index;
} header_entry_t;

/* TABLE */
/* Sized for every register of the build plus the unmapped probes. */
#define ENTRY_LIMIT 1400

static header_entry_t entries[ENTRY_LIMIT];
static int entry_count = -1;

static void add(uint32_t address, uint32_t reset_value, int kind, const char *name, int index)
{
    if (entry_count < ENTRY_LIMIT) {
        entries[entry_count].address = address;
        entries[entry_count].reset_value = reset_value;
        entries[entry_count].kind = kind;
        entries[entry_count].name = name;
        entries[entry_count].index = index;
    }
    entry_count++;
}

static void build_table(void)
{
    static const uint32_t unmapped[] = {
        0x0004u, 0x000Cu, 0x0038u, 0x003Cu, 0x007Cu, 0x0098u, 0x009Cu, 0x00ACu,
        0x00ECu, 0x00FCu, 0x0108u, 0x011Cu, 0x0140u, 0x1000u, 0x1FFCu, 0x2024u,
        0x203Cu, 0x205Cu, 0x2070u, 0x207Cu, 0x3FFCu, 0x4000u, 0x8000u, 0xFFFCu,
    };
    unsigned stream, level, res_class, index;

    entry_count = 0;

    add(MRC_ID, MRC_ID_RESET, CHECK_VALUE, "ID", -1);
    add(MRC_TIMESTAMP, 0, CHECK_MAPPED, "TIMESTAMP", -1);
    add(MRC_IRQ_SUMMARY_LO, MRC_IRQ_SUMMARY_RESET, CHECK_VALUE, "IRQ_SUMMARY_LO", -1);
    add(MRC_IRQ_SUMMARY_HI, MRC_IRQ_SUMMARY_RESET, CHECK_VALUE, "IRQ_SUMMARY_HI", -1);
    add(MRC_GUARD_CYCLES, MRC_GUARD_CYCLES_RESET, CHECK_VALUE, "GUARD_CYCLES", -1);
    add(MRC_FB_TIMEOUT, MRC_FB_TIMEOUT_RESET, CHECK_VALUE, "FB_TIMEOUT", -1);
    add(MRC_MAD_MAX, MRC_MAD_MAX_RESET, CHECK_VALUE, "MAD_MAX", -1);
    add(MRC_VOD_MAX, MRC_VOD_MAX_RESET, CHECK_VALUE, "VOD_MAX", -1);
    add(MRC_P0_MAX, MRC_P0_MAX_RESET, CHECK_VALUE, "P0_MAX", -1);
    add(MRC_BLOCK_CAP, MRC_BLOCK_CAP_RESET, CHECK_VALUE, "BLOCK_CAP", -1);
    add(MRC_FALLBACK_QP, MRC_FALLBACK_QP_RESET, CHECK_VALUE, "FALLBACK_QP", -1);
    add(MRC_LOOP_CTRL, MRC_LOOP_CTRL_RESET, CHECK_VALUE, "LOOP_CTRL", -1);

    for (res_class = 0; res_class < MRC_NUM_RES_CLASSES; res_class++) {
        for (index = 0; index < MRC_NUM_THRESHOLDS; index++) {
            add(MRC_INITQP_THRESH(res_class, index), mrc_initqp_thresh_reset(res_class, index),
                CHECK_VALUE, "INITQP_THRESH", (int)(5 * res_class + index));
        }
    }
    for (index = 0; index < MRC_NUM_INITQP; index++) {
        add(MRC_INITQP_QP(index), mrc_initqp_qp_reset(index), CHECK_VALUE, "INITQP_QP", (int)index);
    }
    for (level = 0; level < MRC_NUM_LEVELS; level++) {
        add(MRC_DEF_SIGMA(level), MRC_DEF_SIGMA_RESET, CHECK_VALUE, "DEF_SIGMA", (int)level);
        add(MRC_DEF_XI2(level), MRC_DEF_XI2_RESET, CHECK_VALUE, "DEF_XI2", (int)level);
        add(MRC_DEF_LOG2_XI1(level), MRC_DEF_LOG2_XI1_RESET, CHECK_VALUE, "DEF_LOG2_XI1",
            (int)level);
    }

    add(MRC_CTX_DBG_ADDR, MRC_CTX_DBG_ADDR_RESET, CHECK_VALUE, "CTX_DBG_ADDR", -1);
    add(MRC_CTX_DBG_STATUS, MRC_CTX_DBG_STATUS_RESET, CHECK_VALUE, "CTX_DBG_STATUS", -1);
    for (index = 0; index < MRC_CTX_DBG_WORDS; index++) {
        add(MRC_CTX_DBG_DATA(index), MRC_CTX_DBG_DATA_RESET, CHECK_VALUE, "CTX_DBG_DATA",
            (int)index);
    }

    /* The shadow words and the ledger counters have no reset value of their
       own, so only their decode is checked. */
    for (stream = 0; stream < MRC_NUM_STREAMS; stream++) {
        for (index = 0; index < MRC_SHADOW_WORDS; index++) {
            add(MRC_CFG0(stream) + 4u * index, 0, CHECK_MAPPED, "shadow word", (int)stream);
        }
        add(MRC_CTRL(stream), MRC_CTRL_RESET, CHECK_VALUE, "CTRL", (int)stream);
        add(MRC_STATUS(stream), MRC_STATUS_RESET, CHECK_VALUE, "STATUS", (int)stream);
        add(MRC_JOB_FRAME(stream), MRC_JOB_FRAME_RESET, CHECK_VALUE, "JOB_FRAME", (int)stream);
        add(MRC_JOB_TIME(stream), MRC_JOB_TIME_RESET, CHECK_VALUE, "JOB_TIME", (int)stream);
        add(MRC_FULLNESS(stream), 0, CHECK_MAPPED, "FULLNESS", (int)stream);
        add(MRC_ERROR(stream), MRC_ERROR_RESET, CHECK_VALUE, "ERROR", (int)stream);
        add(MRC_ERROR_ENABLE(stream), MRC_ERROR_ENABLE_RESET, CHECK_VALUE, "ERROR_ENABLE",
            (int)stream);
        add(MRC_LEDGER_ALLOC(stream), 0, CHECK_MAPPED, "LEDGER_ALLOC", (int)stream);
        add(MRC_LEDGER_COMMITTED(stream), 0, CHECK_MAPPED, "LEDGER_COMMITTED", (int)stream);
        add(MRC_LEDGER_OUTSTANDING(stream), 0, CHECK_MAPPED, "LEDGER_OUTSTANDING", (int)stream);
        add(MRC_LEDGER_INFLIGHT(stream), 0, CHECK_MAPPED, "LEDGER_INFLIGHT", (int)stream);
    }

    for (index = 0; index < sizeof(unmapped) / sizeof(unmapped[0]); index++) {
        add(unmapped[index], 0, CHECK_UNMAPPED, "unmapped", -1);
    }
}

/* DPI ENTRY POINTS */
int regs_header_count(void)
{
    if (entry_count < 0) {
        build_table();
    }
    return entry_count <= ENTRY_LIMIT ? entry_count : -1;
}

unsigned int regs_header_address(int index)
{
    if (index < 0 || index >= regs_header_count()) {
        return 0xFFFFFFFFu;
    }
    return entries[index].address;
}

/* Returns 0 when the read matches the header, 1 otherwise. */
int regs_header_check(int index, unsigned int read_data, int read_error)
{
    const header_entry_t *entry;
    int failed;

    if (index < 0 || index >= regs_header_count()) {
        printf("regs_header_check: entry %d does not exist\n", index);
        return 1;
    }
    entry = &entries[index];

    switch (entry->kind) {
    case CHECK_VALUE:
        failed = read_error != 0 || read_data != entry->reset_value;
        break;
    case CHECK_MAPPED:
        failed = read_error != 0;
        break;
    default:
        failed = read_error == 0;
        break;
    }

    if (failed) {
        printf("regs_header_check: %s[%d] at 0x%04X read 0x%08X error %d, header expects ",
               entry->name, entry->index, entry->address, read_data, read_error);
        if (entry->kind == CHECK_VALUE) {
            printf("0x%08X without error\n", entry->reset_value);
        } else if (entry->kind == CHECK_MAPPED) {
            printf("no error\n");
        } else {
            printf("an error\n");
        }
    }
    return failed;
}
