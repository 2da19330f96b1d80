// Cross-check of translations on the virt machine

#include "xcheck_tables.h"

#define UART_BASE 0x10000000ull
#define UART_LSR 5
#define UART_LSR_THRE 0x20
#define FINISHER_BASE 0x00100000ull
#define FINISHER_PASS 0x5555u
#define FINISHER_FAIL 0x3333u

uint64_t xcheck_load(uint64_t va);
void xcheck_translate_on(uint64_t satp);
void xcheck_translate_off(void);

static void put_char(char c) {
  volatile uint8_t *uart = (volatile uint8_t *)UART_BASE;
  while ((uart[UART_LSR] & UART_LSR_THRE) == 0) {
  }
  uart[0] = (uint8_t)c;
}

static void put_text(const char *text) {
  while (*text != 0) {
    put_char(*text++);
  }
}

static void put_hex(uint64_t value) {
  put_text("0x");
  for (int shift = 60; shift >= 0; shift -= 4) {
    put_char("0123456789abcdef"[(value >> shift) & 0xf]);
  }
}

static void put_dec(uint64_t value) {
  char digits[20];
  int count = 0;
  do {
    digits[count++] = (char)('0' + value % 10);
    value /= 10;
  } while (value != 0);
  while (count > 0) {
    put_char(digits[--count]);
  }
}

void xcheck_exit(unsigned code) {
  volatile uint32_t *finisher = (volatile uint32_t *)FINISHER_BASE;
  *finisher = code == 0 ? FINISHER_PASS : ((code << 16) | FINISHER_FAIL);
  for (;;) {
  }
}

// Report a trap and stop
void xcheck_trap(uint64_t cause, uint64_t epc, uint64_t tval) {
  xcheck_translate_off();
  put_text("TRAP cause ");
  put_hex(cause);
  put_text(" epc ");
  put_hex(epc);
  put_text(" tval ");
  put_hex(tval);
  put_char('\n');
  xcheck_exit(1);
}

// Fill every frame that a load reaches with its own frame number
static void fill_frames(void) {
  for (unsigned m = 0; m < xcheck_map_count; m++) {
    for (unsigned k = 0; k < XCHECK_LOADS_PER_MAP; k++) {
      uint64_t frame = (xcheck_maps[m].pa + xcheck_maps[m].offsets[k]) >> XCHECK_PAGE_SHIFT;
      volatile uint64_t *words = (volatile uint64_t *)(frame << XCHECK_PAGE_SHIFT);
      for (unsigned i = 0; i < 512; i++) {
        words[i] = frame;
      }
    }
  }
}

// Load through every mapping of one scheme and print each value
static unsigned run_scheme(unsigned scheme, uint64_t root) {
  uint64_t mode = scheme == XCHECK_SV39 ? XCHECK_SATP_SV39 : XCHECK_SATP_SV48;
  unsigned loads = 0;
  put_text("ROOT ");
  put_text(xcheck_scheme_name(scheme));
  put_char(' ');
  put_hex(root);
  put_char('\n');
  for (unsigned m = 0; m < xcheck_map_count; m++) {
    if ((xcheck_maps[m].schemes & scheme) == 0) {
      continue;
    }
    for (unsigned k = 0; k < XCHECK_LOADS_PER_MAP; k++) {
      uint64_t va = xcheck_maps[m].va + xcheck_maps[m].offsets[k];
      uint64_t value;
      xcheck_translate_on((mode << 60) | root);
      value = xcheck_load(va);
      xcheck_translate_off();
      put_text("LOAD ");
      put_text(xcheck_scheme_name(scheme));
      put_char(' ');
      put_hex(va);
      put_char(' ');
      put_hex(value);
      put_char('\n');
      loads++;
    }
  }
  return loads;
}

int main(void) {
  struct xcheck_pool pool;
  uint64_t sv39_root;
  uint64_t sv48_root;
  unsigned loads;

  // Build both schemes' tables, then the frames
  put_text("START xcheck\n");
  xcheck_pool_init(&pool, (uint64_t *)XCHECK_POOL_BASE);
  sv39_root = xcheck_build(&pool, XCHECK_SV39);
  sv48_root = xcheck_build(&pool, XCHECK_SV48);
  fill_frames();

  loads = run_scheme(XCHECK_SV39, sv39_root);
  loads += run_scheme(XCHECK_SV48, sv48_root);

  // Sum the tables after the walks, which must not have changed them
  put_text("TABLES ");
  put_dec((pool.next - XCHECK_POOL_BASE) / 8);
  put_text(" words sum ");
  put_hex(xcheck_pool_sum(&pool));
  put_char('\n');
  put_text("DONE ");
  put_dec(loads);
  put_text(" loads\n");
  xcheck_exit(0);
  return 0;
}
