/* Virtual dispatch over object collections */
#ifndef VCALL_H
#define VCALL_H

#include <stdint.h>

struct object;

/* Method table shared by every object of one type */
struct object_type {
  uint64_t (*update)(struct object *self, uint64_t input);
  uint64_t (*weight)(const struct object *self);
};

struct object {
  const struct object_type *type;
  uint64_t state;
  struct object *next;
};

enum vcall_container {
  VCALL_ARRAY,
  VCALL_LIST
};

enum vcall_order {
  VCALL_SORTED,
  VCALL_RANDOM,
  VCALL_INTERLEAVED,
  VCALL_SHUFFLED
};

uint64_t vcall_run(enum vcall_container container, enum vcall_order order);
uint64_t vcall_run_rounds(enum vcall_container container, enum vcall_order order, int rounds);

#endif
