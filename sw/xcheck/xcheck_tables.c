// Cross-check page tables

#include "xcheck_tables.h"

// Pages of every size, placed so that every loaded frame lies in the frame area
const struct xcheck_map xcheck_maps[] = {
    {XCHECK_BOTH, XCHECK_4K, 0x00100000ull, 0x89000000ull, {0x000, 0x008, 0xff8}},
    {XCHECK_BOTH, XCHECK_4K, 0x00101000ull, 0x89003000ull, {0x000, 0x100, 0xff8}},
    {XCHECK_BOTH, XCHECK_4K, 0x00107000ull, 0x89001000ull, {0x000, 0x7f0, 0xff8}},
    {XCHECK_SV39, XCHECK_4K, 0x3ffffff000ull, 0x89005000ull, {0x000, 0x400, 0xff8}},
    {XCHECK_SV48, XCHECK_4K, 0x7ffffffff000ull, 0x89006000ull, {0x000, 0x400, 0xff8}},
    {XCHECK_BOTH, XCHECK_64K, 0x00200000ull, 0x89100000ull, {0x0000, 0x7008, 0xfff8}},
    {XCHECK_BOTH, XCHECK_64K, 0x00230000ull, 0x89140000ull, {0x1000, 0x9000, 0xf000}},
    {XCHECK_BOTH, XCHECK_2M, 0x40000000ull, 0x8a000000ull, {0x000000, 0x103008, 0x1ff000}},
    {XCHECK_BOTH, XCHECK_2M, 0x40600000ull, 0x8a400000ull, {0x001000, 0x0a0000, 0x1fff08}},
    {XCHECK_BOTH, XCHECK_1G, 0x100000000ull, 0x80000000ull, {0x0b000000, 0x0b123008, 0x0ffff000}},
    {XCHECK_SV39, XCHECK_1G, 0x3f80000000ull, 0x80000000ull, {0x0b200000, 0x0b345000, 0x0fffe008}},
    {XCHECK_SV48, XCHECK_1G, 0x400000000000ull, 0x80000000ull, {0x0b200000, 0x0b345000, 0x0fffe008}},
    {XCHECK_SV48, XCHECK_512G, 0x8000000000ull, 0x00000000ull, {0x8c000000, 0x8c456008, 0x8fffd000}},
    {XCHECK_SV48, XCHECK_512G, 0x7f0000000000ull, 0x00000000ull, {0x8d000000, 0x8d0ff000, 0x8ffff008}},
};

const unsigned xcheck_map_count = sizeof(xcheck_maps) / sizeof(xcheck_maps[0]);

uint64_t xcheck_page_bytes(enum xcheck_size size) {
  switch (size) {
    case XCHECK_64K:
      return 0x10000ull;
    case XCHECK_2M:
      return 0x200000ull;
    case XCHECK_1G:
      return 0x40000000ull;
    case XCHECK_512G:
      return 0x8000000000ull;
    default:
      return 0x1000ull;
  }
}

const char *xcheck_scheme_name(unsigned scheme) {
  return scheme == XCHECK_SV39 ? "sv39" : "sv48";
}

static unsigned leaf_level(enum xcheck_size size) {
  switch (size) {
    case XCHECK_2M:
      return 1;
    case XCHECK_1G:
      return 2;
    case XCHECK_512G:
      return 3;
    default:
      return 0;
  }
}

static uint64_t *word_at(struct xcheck_pool *pool, uint64_t pa) {
  return pool->words + (pa - XCHECK_POOL_BASE) / 8;
}

// Take one zeroed table page from the pool
static uint64_t new_table(struct xcheck_pool *pool) {
  uint64_t pa = pool->next;
  uint64_t *words = word_at(pool, pa);
  for (unsigned i = 0; i < 512; i++) {
    words[i] = 0;
  }
  pool->next += 0x1000ull;
  return pa;
}

static uint64_t make_pte(uint64_t ppn, uint64_t flags) {
  return ((ppn & 0xfffffffffffull) << 10) | flags;
}

// Find or make the entry for va at level
static uint64_t *slot(struct xcheck_pool *pool, uint64_t root, unsigned levels, uint64_t va,
                      unsigned level) {
  uint64_t table = root;
  for (unsigned lvl = levels - 1; lvl > level; lvl--) {
    uint64_t *entry = word_at(pool, table + ((va >> (12 + 9 * lvl)) & 0x1ff) * 8);
    if ((*entry & XCHECK_PTE_V) == 0) {
      *entry = make_pte(new_table(pool) >> XCHECK_PAGE_SHIFT, XCHECK_PTE_V);
    }
    table = ((*entry >> 10) & 0xfffffffffffull) << XCHECK_PAGE_SHIFT;
  }
  return word_at(pool, table + ((va >> (12 + 9 * level)) & 0x1ff) * 8);
}

void xcheck_pool_init(struct xcheck_pool *pool, uint64_t *words) {
  pool->words = words;
  pool->next = XCHECK_POOL_BASE;
}

// Build one scheme's tables and return the root's frame number
uint64_t xcheck_build(struct xcheck_pool *pool, unsigned scheme) {
  unsigned levels = scheme == XCHECK_SV39 ? 3 : 4;
  uint64_t root = new_table(pool);
  uint64_t flags = XCHECK_PTE_V | XCHECK_PTE_R | XCHECK_PTE_W | XCHECK_PTE_A | XCHECK_PTE_D;
  for (unsigned m = 0; m < xcheck_map_count; m++) {
    const struct xcheck_map *map = &xcheck_maps[m];
    uint64_t ppn = map->pa >> XCHECK_PAGE_SHIFT;
    if ((map->schemes & scheme) == 0) {
      continue;
    }

    // Write sixteen entries of one NAPOT encoding for a 64 KiB page
    if (map->size == XCHECK_64K) {
      for (unsigned i = 0; i < 16; i++) {
        *slot(pool, root, levels, map->va + i * 0x1000ull, 0) =
            make_pte((ppn & ~0xfull) | 0x8ull, flags | XCHECK_PTE_N);
      }
    } else {
      *slot(pool, root, levels, map->va, leaf_level(map->size)) = make_pte(ppn, flags);
    }
  }
  return root >> XCHECK_PAGE_SHIFT;
}

// Sum the pool with a rotate, so that a moved word changes the result
uint64_t xcheck_pool_sum(const struct xcheck_pool *pool) {
  uint64_t sum = 0;
  uint64_t words = (pool->next - XCHECK_POOL_BASE) / 8;
  for (uint64_t i = 0; i < words; i++) {
    sum = ((sum << 7) | (sum >> 57)) ^ pool->words[i];
  }
  return sum;
}
