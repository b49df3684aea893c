// Mealworm-FTL testbench memories and reference model

#ifndef MW_MODEL_H
#define MW_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define MW_UNIT_BYTES 4096u

// DRAM store
uint8_t *mw_dram_page(uint64_t addr);
void mw_dram_copy_out(uint64_t addr, uint8_t *dst, uint32_t bytes);
void mw_dram_copy_in(uint64_t addr, const uint8_t *src, uint32_t bytes);
uint64_t mw_mix64(uint64_t x);
int tb_dram_uniform(long long addr, int bytes, long long *word);

// Reference model hooks used by the superblock table
void mdl_reloc_commit(int map_idx, int old_ppa, int new_ppa);
void mdl_lost_commit(int map_idx, int old_ppa);

// Bad-block records seen in the journal
void mdl_fault_note_bad(int map_idx, int ppa);

// Flash unit contents
int mw_nand_unit_word(int key, int page, int unit, uint64_t *word);

#ifdef __cplusplus
}
#endif

#endif
