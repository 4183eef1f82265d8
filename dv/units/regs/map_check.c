#include <stdio.h>
#include <string.h>

#include "bfec_regs.h"

struct doc_reg {
  const char *name;
  const char *access;
  unsigned header_offset;
  unsigned offset;
  unsigned header_reset;
  unsigned reset;
};

struct doc_field {
  const char *reg;
  const char *name;
  unsigned header_shift;
  unsigned header_width;
  unsigned header_mask;
  unsigned lsb;
  unsigned msb;
  unsigned reset;
};

#include "doc_tables.inc"

#define REGS (sizeof doc_regs / sizeof doc_regs[0])
#define FIELDS (sizeof doc_fields / sizeof doc_fields[0])

static int checks;
static int failures;

static void check(int ok, const char *what, const char *name) {
  checks++;
  if (!ok) {
    failures++;
    printf("FAIL %s: %s\n", name, what);
  }
}

static unsigned field_mask(const struct doc_field *f) {
  unsigned width = f->msb - f->lsb + 1;
  return (width == 32 ? 0xffffffffu : ((1u << width) - 1u)) << f->lsb;
}

int main(void) {
  /* HEADER AGAINST THE DOCUMENT */
  for (unsigned r = 0; r < REGS; r++) {
    const struct doc_reg *reg = &doc_regs[r];
    check(reg->header_offset == reg->offset, "offset differs from the document", reg->name);
    check(reg->header_reset == reg->reset, "reset differs from the document", reg->name);
  }
  for (unsigned i = 0; i < FIELDS; i++) {
    const struct doc_field *f = &doc_fields[i];
    check(f->msb < 32 && f->lsb <= f->msb, "bits outside the word", f->name);
    check(f->header_shift == f->lsb, "shift differs from the document", f->name);
    check(f->header_width == f->msb - f->lsb + 1, "width differs from the document", f->name);
    check(f->header_mask == field_mask(f), "mask differs from the document", f->name);
  }

  /* EVERY HEADER MACRO READ FROM THE DOCUMENT */
  check(HEADER_MACROS == 2 * REGS + 3 * FIELDS, "header has macros the document lacks", "header");

  /* THE DOCUMENT'S OWN CONSISTENCY */
  for (unsigned r = 0; r < REGS; r++) {
    const struct doc_reg *reg = &doc_regs[r];
    unsigned used = 0;
    unsigned reset = 0;
    int fields = 0;
    check(reg->offset % 4 == 0 && reg->offset < 0x1000, "offset not a word in the window",
          reg->name);
    for (unsigned s = r + 1; s < REGS; s++) {
      check(doc_regs[s].offset != reg->offset, "offset used twice", reg->name);
    }
    check(!strcmp(reg->access, "RO") || !strcmp(reg->access, "RW") ||
              !strcmp(reg->access, "W1C") || !strcmp(reg->access, "CLR"),
          "access type unknown", reg->name);
    for (unsigned i = 0; i < FIELDS; i++) {
      const struct doc_field *f = &doc_fields[i];
      if (strcmp(f->reg, reg->name)) continue;
      fields++;
      check((used & field_mask(f)) == 0, "fields overlap", f->name);
      check((f->reset & ~(field_mask(f) >> f->lsb)) == 0, "reset wider than the field", f->name);
      used |= field_mask(f);
      reset |= f->reset << f->lsb;
    }
    check(fields > 0, "no fields", reg->name);
    check(reset == reg->reset, "field resets do not make the register reset", reg->name);
  }
  for (unsigned i = 0; i < FIELDS; i++) {
    int found = 0;
    for (unsigned r = 0; r < REGS; r++) found |= !strcmp(doc_fields[i].reg, doc_regs[r].name);
    check(found, "field of no register", doc_fields[i].name);
  }

  if (failures || checks == 0) {
    printf("%d of %d checks failed\n", failures, checks);
    return 1;
  }
  printf("TEST PASSED regs-header: %d checks, %u registers, %u fields\n", checks, (unsigned)REGS,
         (unsigned)FIELDS);
  return 0;
}
