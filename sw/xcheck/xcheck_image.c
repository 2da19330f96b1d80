// Cross-check table image writer

#include <stdio.h>
#include <stdlib.h>

#include "xcheck_tables.h"

// Count the loads that the program makes through both schemes
static unsigned load_count(void) {
  unsigned count = 0;
  for (unsigned m = 0; m < xcheck_map_count; m++) {
    count += ((xcheck_maps[m].schemes & XCHECK_SV39) != 0) * XCHECK_LOADS_PER_MAP;
    count += ((xcheck_maps[m].schemes & XCHECK_SV48) != 0) * XCHECK_LOADS_PER_MAP;
  }
  return count;
}

// Build the tables as the program does and write every non-zero word
int main(int argc, char **argv) {
  struct xcheck_pool pool;
  uint64_t *words;
  uint64_t sv39_root;
  uint64_t sv48_root;
  uint64_t count;
  FILE *out;

  if (argc != 2) {
    fprintf(stderr, "usage: %s IMAGE\n", argv[0]);
    return 2;
  }
  words = calloc(XCHECK_POOL_SIZE / 8, sizeof(uint64_t));
  if (words == NULL) {
    fprintf(stderr, "xcheck_image: out of memory\n");
    return 1;
  }
  xcheck_pool_init(&pool, words);
  sv39_root = xcheck_build(&pool, XCHECK_SV39);
  sv48_root = xcheck_build(&pool, XCHECK_SV48);
  if (pool.next > XCHECK_POOL_BASE + XCHECK_POOL_SIZE) {
    fprintf(stderr, "xcheck_image: tables overflow the pool\n");
    return 1;
  }

  out = fopen(argv[1], "w");
  if (out == NULL) {
    perror(argv[1]);
    return 1;
  }
  count = (pool.next - XCHECK_POOL_BASE) / 8;
  fprintf(out, "# Page tables of the translation cross-check, written by xcheck_image\n");
  fprintf(out, "root sv39 %llx\n", (unsigned long long)sv39_root);
  fprintf(out, "root sv48 %llx\n", (unsigned long long)sv48_root);
  fprintf(out, "sum %llu %llx\n", (unsigned long long)count,
          (unsigned long long)xcheck_pool_sum(&pool));
  fprintf(out, "loads %u\n", load_count());
  for (uint64_t i = 0; i < count; i++) {
    if (words[i] != 0) {
      fprintf(out, "pte %llx %llx\n", (unsigned long long)(XCHECK_POOL_BASE + i * 8),
              (unsigned long long)words[i]);
    }
  }
  fclose(out);
  printf("xcheck_image: %llu table words, roots sv39 %llx sv48 %llx\n", (unsigned long long)count,
         (unsigned long long)sv39_root, (unsigned long long)sv48_root);
  return 0;
}
