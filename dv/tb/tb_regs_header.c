/* The software register header as a table, for the register test */
#include "tdr_regs.h"

typedef struct {
  const char *name;
  unsigned addr;
  unsigned access;
  unsigned reset;
  unsigned mask;
} header_reg_t;

#define HEADER_ROW(name, offset, access, reset, mask) {#name, offset, access, reset, mask},

static const header_reg_t header_regs[] = {TDR_REG_LIST(HEADER_ROW)};

int tb_header_count(void) { return (int)(sizeof(header_regs) / sizeof(header_regs[0])); }

void tb_header_row(int row, const char **name, int *addr, int *access, int *reset, int *mask) {
  *name = header_regs[row].name;
  *addr = (int)header_regs[row].addr;
  *access = (int)header_regs[row].access;
  *reset = (int)header_regs[row].reset;
  *mask = (int)header_regs[row].mask;
}
