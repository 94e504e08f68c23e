/* List walked two nodes a step, with a call through the second node of each pair */
#include "case_support.h"

#define NODE_COUNT 128
#define METHOD_COUNT 4
#define ROUNDS 40

struct node;

typedef uint64_t (*method_fn)(struct node *self, uint64_t input);

struct node {
  method_fn method;
  uint64_t state;
  struct node *next;
};

/* Leaf methods, which keep the walk's saved registers untouched */
static uint64_t method_add(struct node *self, uint64_t input)
{
  self->state += input;
  return self->state;
}

static uint64_t method_xor(struct node *self, uint64_t input)
{
  self->state ^= input * 0x9e3779b97f4a7c15ull;
  return input + (self->state >> 9);
}

static uint64_t method_rotate(struct node *self, uint64_t input)
{
  self->state = (self->state << 7) | (self->state >> 57);
  return input - self->state;
}

static uint64_t method_keep(struct node *self, uint64_t input)
{
  return input ^ self->state;
}

static const method_fn methods[METHOD_COUNT] = {method_add, method_xor, method_rotate, method_keep};
static struct node pool[NODE_COUNT];

/* Link the pool in order and draw each node's method */
static void build(void)
{
  uint64_t seed = 0x2468ace;

  for (unsigned index = 0; index < NODE_COUNT; index++) {
    pool[index].method = methods[lcg_next(&seed) % METHOD_COUNT];
    pool[index].state = index;
    pool[index].next = index + 1 < NODE_COUNT ? &pool[index + 1] : 0;
  }
}

/* The load of the pair's second node feeds the load of the next pair's first node and back, so
   each of the two loads is the other's producer */
__attribute__((noipa)) static uint64_t walk_pairs(struct node *head, uint64_t total)
{
  struct node *item = head;

  while (item) {
    struct node *second = item->next;
    struct node *following = second->next;
    total = second->method(second, total);
    item = following;
  }
  return total;
}

int main(void)
{
  uint64_t total = 0;

  build();
  for (int round = 0; round < ROUNDS; round++) {
    total = walk_pairs(&pool[0], total);
  }
  result_sink = total;
  return 0;
}
