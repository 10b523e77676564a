#include <stdio.h>

#include "../../../sw/include/mrc_md_regs.h"

/* LAYOUT CHECKS */
_Static_assert(MRC_MD_DROP_COUNT(3) == 0x002Cu, "last drop counter");
_Static_assert(MRC_MD_STREAM_BASE(63) == 0x1FC0u, "last stream base");
_Static_assert(MRC_MD_ACTIVE_ROUNDING(0) - MRC_MD_STREAM_BASE(0) == 0x34u, "last stream register");
_Static_assert(MRC_MD_RATE_MAG(1, 1, 3) == 0x21CCu, "last rate-table word");
_Static_assert(MRC_MD_RATE_TABLE(0, 0, MRC_MD_TABLE_ZERO, 0) == MRC_MD_RATE_ZERO(0, 0, 0),
               "rate-table order");

enum { CHECK_VALUE, CHECK_UNMAPPED };

typedef struct {
    uint32_t address;
    uint32_t reset_value;
    int kind;
    const char *name;
    int index;
} header_entry_t;

/* TABLE */
/* Sized for every register of the build plus the unmapped probes. */
#define ENTRY_LIMIT 900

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
    /* Gaps between listed registers, stream words that are not listed, the
       unused table words and the space above the tables. */
    static const uint32_t unmapped[] = {
        0x0008u, 0x000Cu, 0x0030u, 0x0034u, 0x0040u, 0x0FFCu, 0x1018u, 0x101Cu,
        0x1020u, 0x1038u, 0x103Cu, 0x1FD8u, 0x1FFCu, 0x2004u, 0x2008u, 0x200Cu,
        0x2050u, 0x207Cu, 0x2084u, 0x2150u, 0x21FCu, 0x2200u, 0x3000u, 0x4000u,
        0x8000u, 0xFFFCu,
    };
    static const char *const table_names[4] = {"RATE_LAST", "RATE_SIG", "RATE_ZERO", "RATE_MAG"};
    static const uint32_t shadow_resets[MRC_MD_SHADOW_WORDS] = {
        MRC_MD_LAMBDA01_RESET, MRC_MD_LAMBDA23_RESET, MRC_MD_LAMBDA4_RESET, MRC_MD_CHROMA_RESET,
        MRC_MD_ROUNDING_RESET,
    };
    unsigned stream, port, word, bank, set, table;

    entry_count = 0;

    add(MRC_MD_ID, MRC_MD_ID_RESET, CHECK_VALUE, "ID", -1);
    add(MRC_MD_BANK_STATUS, MRC_MD_BANK_STATUS_RESET, CHECK_VALUE, "BANK_STATUS", -1);
    add(MRC_MD_ERR_STATUS_LO, MRC_MD_ERR_STATUS_RESET, CHECK_VALUE, "ERR_STATUS_LO", -1);
    add(MRC_MD_ERR_STATUS_HI, MRC_MD_ERR_STATUS_RESET, CHECK_VALUE, "ERR_STATUS_HI", -1);
    add(MRC_MD_ERR_ENABLE_LO, MRC_MD_ERR_ENABLE_RESET, CHECK_VALUE, "ERR_ENABLE_LO", -1);
    add(MRC_MD_ERR_ENABLE_HI, MRC_MD_ERR_ENABLE_RESET, CHECK_VALUE, "ERR_ENABLE_HI", -1);
    for (port = 0; port < MRC_MD_NUM_PORTS; port++) {
        add(MRC_MD_DROP_COUNT(port), MRC_MD_DROP_COUNT_RESET, CHECK_VALUE, "DROP_COUNT", (int)port);
    }

    for (stream = 0; stream < MRC_MD_NUM_STREAMS; stream++) {
        add(MRC_MD_STREAM_CTRL(stream), MRC_MD_STREAM_CTRL_RESET, CHECK_VALUE, "STREAM_CTRL",
            (int)stream);
        for (word = 0; word < MRC_MD_SHADOW_WORDS; word++) {
            add(MRC_MD_SHADOW(stream, word), shadow_resets[word], CHECK_VALUE, "shadow word",
                (int)stream);
            add(MRC_MD_ACTIVE(stream, word), shadow_resets[word], CHECK_VALUE, "active word",
                (int)stream);
        }
    }

    for (bank = 0; bank < MRC_MD_NUM_BANKS; bank++) {
        for (set = 0; set < MRC_MD_NUM_SETS; set++) {
            add(MRC_MD_RATE_CBF(bank, set), MRC_MD_RATE_CBF_RESET, CHECK_VALUE, "RATE_CBF",
                (int)(2 * bank + set));
            for (table = 0; table < 4; table++) {
                for (word = 0; word < MRC_MD_RATE_TABLE_WORDS; word++) {
                    add(MRC_MD_RATE_TABLE(bank, set, table, word),
                        mrc_md_rate_word_reset(table, word), CHECK_VALUE, table_names[table],
                        (int)(2 * bank + set));
                }
            }
        }
    }

    for (word = 0; word < sizeof(unmapped) / sizeof(unmapped[0]); word++) {
        add(unmapped[word], 0, CHECK_UNMAPPED, "unmapped", -1);
    }
}

/* DPI ENTRY POINTS */
int md_regs_header_count(void)
{
    if (entry_count < 0) {
        build_table();
    }
    return entry_count <= ENTRY_LIMIT ? entry_count : -1;
}

unsigned int md_regs_header_address(int index)
{
    if (index < 0 || index >= md_regs_header_count()) {
        return 0xFFFFFFFFu;
    }
    return entries[index].address;
}

/* Returns 0 when the read matches the header, 1 otherwise. An unmapped
   address must also read 0. */
int md_regs_header_check(int index, unsigned int read_data, int read_error)
{
    const header_entry_t *entry;
    int failed;

    if (index < 0 || index >= md_regs_header_count()) {
        printf("md_regs_header_check: entry %d does not exist\n", index);
        return 1;
    }
    entry = &entries[index];

    if (entry->kind == CHECK_VALUE) {
        failed = read_error != 0 || read_data != entry->reset_value;
    } else {
        failed = read_error == 0 || read_data != 0;
    }

    if (failed) {
        printf("md_regs_header_check: %s[%d] at 0x%04X read 0x%08X error %d, header expects ",
               entry->name, entry->index, entry->address, read_data, read_error);
        if (entry->kind == CHECK_VALUE) {
            printf("0x%08X without error\n", entry->reset_value);
        } else {
            printf("an error and 0\n");
        }
    }
    return failed;
}
