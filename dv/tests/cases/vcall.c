/* Object types and dispatch loops */
#include "vcall.h"

#include "case_support.h"

#define TYPE_COUNT 6
#define OBJECT_COUNT 96
#define ROUNDS 20

/* Methods */
static uint64_t counter_update(struct object *self, uint64_t input)
{
  self->state += 1;
  return input + self->state;
}

static uint64_t counter_weight(const struct object *self)
{
  return self->state;
}

static uint64_t mixer_update(struct object *self, uint64_t input)
{
  self->state ^= input * 0x9e3779b97f4a7c15ull;
  return self->state >> 7;
}

static uint64_t mixer_weight(const struct object *self)
{
  return self->state & 0xff;
}

static uint64_t scaler_update(struct object *self, uint64_t input)
{
  self->state = self->state * 3 + (input & 0xf);
  return input ^ self->state;
}

static uint64_t scaler_weight(const struct object *self)
{
  return self->state >> 3;
}

static uint64_t rotator_update(struct object *self, uint64_t input)
{
  self->state = (self->state << 5) | (self->state >> 59);
  return input - self->state;
}

static uint64_t rotator_weight(const struct object *self)
{
  return self->state | 1;
}

static uint64_t limiter_update(struct object *self, uint64_t input)
{
  if (input > self->state) {
    self->state = input;
  }
  return input >> 1;
}

static uint64_t limiter_weight(const struct object *self)
{
  return self->state >> 11;
}

static uint64_t accumulator_update(struct object *self, uint64_t input)
{
  self->state += input;
  return self->state;
}

static uint64_t accumulator_weight(const struct object *self)
{
  return ~self->state;
}

/* Method tables */
static const struct object_type types[TYPE_COUNT] = {
    {counter_update, counter_weight},
    {mixer_update, mixer_weight},
    {scaler_update, scaler_weight},
    {rotator_update, rotator_weight},
    {limiter_update, limiter_weight},
    {accumulator_update, accumulator_weight},
};

static struct object pool[OBJECT_COUNT];
static struct object *array[OBJECT_COUNT];

/* Choose each object's type for the requested order */
static void build(enum vcall_order order)
{
  uint64_t seed = 0x1234567;

  for (unsigned index = 0; index < OBJECT_COUNT; index++) {
    unsigned type_index;
    if (order == VCALL_SORTED) {
      type_index = index * TYPE_COUNT / OBJECT_COUNT;
    } else if (order == VCALL_RANDOM || order == VCALL_SHUFFLED) {
      type_index = lcg_next(&seed) % TYPE_COUNT;
    } else {
      type_index = index % TYPE_COUNT;
    }
    pool[index].type = &types[type_index];
    pool[index].state = index;
    pool[index].next = index + 1 < OBJECT_COUNT ? &pool[index + 1] : 0;
    array[index] = &pool[index];
  }
}

__attribute__((noipa)) static uint64_t walk_array(uint64_t total)
{
  for (unsigned index = 0; index < OBJECT_COUNT; index++) {
    struct object *item = array[index];
    total = item->type->update(item, total);
    total += item->type->weight(item);
  }
  return total;
}

__attribute__((noipa)) static uint64_t walk_list(struct object *head, uint64_t total)
{
  for (struct object *item = head; item; item = item->next) {
    total = item->type->update(item, total);
    total += item->type->weight(item);
  }
  return total;
}

uint64_t vcall_run(enum vcall_container container, enum vcall_order order)
{
  return vcall_run_rounds(container, order, ROUNDS);
}

uint64_t vcall_run_rounds(enum vcall_container container, enum vcall_order order, int rounds)
{
  uint64_t total = 0;
  uint64_t seed = 0x7654321;

  build(order);
  for (int round = 0; round < rounds; round++) {
    /* Draw every object's type again, so that no round repeats the last */
    if (order == VCALL_SHUFFLED) {
      for (unsigned index = 0; index < OBJECT_COUNT; index++) {
        pool[index].type = &types[lcg_next(&seed) % TYPE_COUNT];
      }
    }
    if (container == VCALL_ARRAY) {
      total = walk_array(total);
    } else {
      total = walk_list(&pool[0], total);
    }
  }
  return total;
}
