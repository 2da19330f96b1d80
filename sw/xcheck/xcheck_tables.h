// Cross-check page tables

#ifndef XCHECK_TABLES_H
#define XCHECK_TABLES_H

#include <stdint.h>

#define XCHECK_PAGE_SHIFT 12
#define XCHECK_LOADS_PER_MAP 3

// Physical layout shared by the program and the image writer
#define XCHECK_POOL_BASE 0x80100000ull
#define XCHECK_POOL_SIZE 0x00100000ull
#define XCHECK_FRAMES_BASE 0x88000000ull
#define XCHECK_RAM_END 0x90000000ull

#define XCHECK_SATP_SV39 8ull
#define XCHECK_SATP_SV48 9ull

#define XCHECK_PTE_V (1ull << 0)
#define XCHECK_PTE_R (1ull << 1)
#define XCHECK_PTE_W (1ull << 2)
#define XCHECK_PTE_A (1ull << 6)
#define XCHECK_PTE_D (1ull << 7)
#define XCHECK_PTE_N (1ull << 63)

enum xcheck_size {
  XCHECK_4K,
  XCHECK_64K,
  XCHECK_2M,
  XCHECK_1G,
  XCHECK_512G
};

enum xcheck_scheme {
  XCHECK_SV39 = 1,
  XCHECK_SV48 = 2,
  XCHECK_BOTH = 3
};

struct xcheck_map {
  unsigned schemes;
  enum xcheck_size size;
  uint64_t va;
  uint64_t pa;
  uint64_t offsets[XCHECK_LOADS_PER_MAP];
};

// Table memory seen through a window, physical on the target and a buffer on the host
struct xcheck_pool {
  uint64_t *words;
  uint64_t next;
};

extern const struct xcheck_map xcheck_maps[];
extern const unsigned xcheck_map_count;

uint64_t xcheck_page_bytes(enum xcheck_size size);
const char *xcheck_scheme_name(unsigned scheme);
void xcheck_pool_init(struct xcheck_pool *pool, uint64_t *words);
uint64_t xcheck_build(struct xcheck_pool *pool, unsigned scheme);
uint64_t xcheck_pool_sum(const struct xcheck_pool *pool);

#endif
