/* Event handlers, sort comparators and tree visitors called through pointers */
#include "workload.h"

#define EVENTS 1200
#define SORTS 24
#define SORT_LENGTH 20
#define TREE_NODES 63
#define WALKS 12

/* Event loop */
enum event { READ, WRITE, TIMER, FAULT, IDLE, EVENT_KINDS };

struct device {
    uint32_t reads;
    uint32_t writes;
    uint32_t ticks;
    uint32_t faults;
    uint32_t idles;
    uint32_t data;
    uint32_t depth;
};

typedef void (*event_handler)(struct device *, uint32_t);

__attribute__((noinline)) static void on_read(struct device *device, uint32_t value)
{
    device->reads++;
    device->data ^= value;
    if (device->depth)
        device->depth--;
}

__attribute__((noinline)) static void on_write(struct device *device, uint32_t value)
{
    device->writes++;
    device->data += value & 0xff;
    device->depth++;
}

__attribute__((noinline)) static void on_timer(struct device *device, uint32_t value)
{
    device->ticks++;
    device->data = (device->data << 1) | (value & 1);
}

__attribute__((noinline)) static void on_fault(struct device *device, uint32_t value)
{
    device->faults++;
    device->data -= value >> 4;
    device->depth = 0;
}

__attribute__((noinline)) static void on_idle(struct device *device, uint32_t value)
{
    (void)value;
    device->idles++;
}

/* Attached at run time, because from a constant table GCC picks the handler
   address in the branches and splits the call site */
static event_handler handlers[EVENT_KINDS];

__attribute__((noinline)) static void attach(enum event kind, event_handler handler)
{
    handlers[kind] = handler;
}

/* The handler follows from the branches taken here, so the target of the
   call correlates with their outcomes */
static enum event classify(const struct device *device, uint32_t random)
{
    if ((random & 0x3f) == 0)
        return FAULT;
    if (device->depth > 4)
        return READ;
    if (random & 0x100) {
        if (random & 0x200)
            return WRITE;
        return READ;
    }
    if (random & 0xc00)
        return TIMER;
    return IDLE;
}

static int run_events(void)
{
    struct device device = {0, 0, 0, 0, 0, 0, 0};
    struct device expected = {0, 0, 0, 0, 0, 0, 0};
    uint32_t seed = 0xe7e17u;

    attach(READ, on_read);
    attach(WRITE, on_write);
    attach(TIMER, on_timer);
    attach(FAULT, on_fault);
    attach(IDLE, on_idle);
    for (int i = 0; i < EVENTS; i++) {
        uint32_t random = next_random(&seed);
        handlers[classify(&device, random)](&device, random);
    }

    /* Same events with the handlers written out */
    seed = 0xe7e17u;
    for (int i = 0; i < EVENTS; i++) {
        uint32_t random = next_random(&seed);
        enum event kind = classify(&expected, random);
        if (kind == READ) {
            expected.reads++;
            expected.data ^= random;
            if (expected.depth)
                expected.depth--;
        } else if (kind == WRITE) {
            expected.writes++;
            expected.data += random & 0xff;
            expected.depth++;
        } else if (kind == TIMER) {
            expected.ticks++;
            expected.data = (expected.data << 1) | (random & 1);
        } else if (kind == FAULT) {
            expected.faults++;
            expected.data -= random >> 4;
            expected.depth = 0;
        } else {
            expected.idles++;
        }
    }

    return device.reads != expected.reads || device.writes != expected.writes ||
           device.ticks != expected.ticks || device.faults != expected.faults ||
           device.idles != expected.idles || device.data != expected.data ||
           device.reads + device.writes + device.ticks + device.faults + device.idles != EVENTS;
}

/* Sorting */
typedef int (*comparator)(int32_t, int32_t);

/* Set bits, since there is no libgcc for __builtin_popcount */
static int ones(uint32_t value)
{
    int count = 0;
    for (; value; value &= value - 1)
        count++;
    return count;
}

__attribute__((noinline)) static int ascending(int32_t a, int32_t b)
{
    return a > b;
}

__attribute__((noinline)) static int descending(int32_t a, int32_t b)
{
    return a < b;
}

/* Last decimal digit first, then value */
__attribute__((noinline)) static int by_digit(int32_t a, int32_t b)
{
    int32_t digit_a = a % 10;
    int32_t digit_b = b % 10;
    return digit_a != digit_b ? digit_a > digit_b : a > b;
}

__attribute__((noinline)) static int by_ones(int32_t a, int32_t b)
{
    int ones_a = ones((uint32_t)a);
    int ones_b = ones((uint32_t)b);
    return ones_a != ones_b ? ones_a > ones_b : a > b;
}

static comparator const orders[4] = {ascending, descending, by_digit, by_ones};

/* Insertion sort, moving while the comparator says out of order */
static void sort(int32_t *data, int count, comparator out_of_order)
{
    for (int i = 1; i < count; i++) {
        int32_t value = data[i];
        int j = i;
        while (j > 0 && out_of_order(data[j - 1], value)) {
            data[j] = data[j - 1];
            j--;
        }
        data[j] = value;
    }
}

static int in_order(int order, int32_t a, int32_t b)
{
    int32_t key_a;
    int32_t key_b;
    switch (order) {
    case 0:
        return a <= b;
    case 1:
        return a >= b;
    case 2:
        key_a = a % 10;
        key_b = b % 10;
        return key_a < key_b || (key_a == key_b && a <= b);
    default:
        key_a = ones((uint32_t)a);
        key_b = ones((uint32_t)b);
        return key_a < key_b || (key_a == key_b && a <= b);
    }
}

static int run_sorts(void)
{
    uint32_t seed = 0x5027u;
    int32_t data[SORT_LENGTH];

    for (int round = 0; round < SORTS; round++) {
        int order = (int)(next_random(&seed) & 3);
        uint32_t sum = 0;
        for (int i = 0; i < SORT_LENGTH; i++) {
            data[i] = (int32_t)(next_random(&seed) % 1000u);
            sum += (uint32_t)data[i] * 2654435761u;
        }
        sort(data, SORT_LENGTH, orders[order]);
        for (int i = 0; i < SORT_LENGTH; i++) {
            sum -= (uint32_t)data[i] * 2654435761u;
            if (i > 0 && !in_order(order, data[i - 1], data[i]))
                return 1;
        }
        if (sum)
            return 1;
    }
    return 0;
}

/* Tree walks */
struct node {
    int32_t key;
    struct node *left;
    struct node *right;
};

struct tally {
    int32_t leaves;
    int32_t inner;
    int64_t sum;
};

typedef void (*visit_fn)(const struct node *, struct tally *);

struct visitor {
    visit_fn leaf;
    visit_fn left_only;
    visit_fn right_only;
    visit_fn both;
};

__attribute__((noinline)) static void count_leaf(const struct node *node, struct tally *tally)
{
    (void)node;
    tally->leaves++;
}

__attribute__((noinline)) static void count_inner(const struct node *node, struct tally *tally)
{
    (void)node;
    tally->inner++;
}

__attribute__((noinline)) static void sum_leaf(const struct node *node, struct tally *tally)
{
    tally->sum += node->key;
}

__attribute__((noinline)) static void sum_left(const struct node *node, struct tally *tally)
{
    tally->sum += node->key - node->left->key;
}

__attribute__((noinline)) static void sum_right(const struct node *node, struct tally *tally)
{
    tally->sum += node->right->key - node->key;
}

__attribute__((noinline)) static void sum_both(const struct node *node, struct tally *tally)
{
    tally->sum += node->right->key - node->left->key;
}

static const struct visitor counter = {count_leaf, count_inner, count_inner, count_inner};
static const struct visitor summer = {sum_leaf, sum_left, sum_right, sum_both};

static struct node nodes[TREE_NODES];

/* The children tests choose the callback, right before the call */
static void walk(const struct node *node, const struct visitor *visitor, struct tally *tally)
{
    visit_fn visit;
    if (node->left) {
        if (node->right)
            visit = visitor->both;
        else
            visit = visitor->left_only;
    } else if (node->right) {
        visit = visitor->right_only;
    } else {
        visit = visitor->leaf;
    }
    visit(node, tally);
    if (node->left)
        walk(node->left, visitor, tally);
    if (node->right)
        walk(node->right, visitor, tally);
}

static int64_t direct_sum(const struct node *node)
{
    int64_t low = node->left ? node->left->key : node->key;
    int64_t high = node->right ? node->right->key : node->key;
    int64_t sum = node->left || node->right ? high - low : node->key;
    if (node->left)
        sum += direct_sum(node->left);
    if (node->right)
        sum += direct_sum(node->right);
    return sum;
}

static int32_t direct_leaves(const struct node *node)
{
    if (!node->left && !node->right)
        return 1;
    return (node->left ? direct_leaves(node->left) : 0) + (node->right ? direct_leaves(node->right) : 0);
}

static int run_walks(void)
{
    uint32_t seed = 0x7ee5u;
    int used = 1;

    nodes[0].key = 5000;
    while (used < TREE_NODES) {
        int32_t key = (int32_t)(next_random(&seed) % 10000u);
        struct node *at = &nodes[0];
        for (;;) {
            struct node **link = key < at->key ? &at->left : &at->right;
            if (!*link) {
                nodes[used].key = key;
                *link = &nodes[used++];
                break;
            }
            at = *link;
        }
    }

    struct tally counts = {0, 0, 0};
    struct tally sums = {0, 0, 0};
    for (int i = 0; i < WALKS; i++)
        walk(&nodes[0], (i & 1) ? &summer : &counter, (i & 1) ? &sums : &counts);

    int32_t leaves = direct_leaves(&nodes[0]);
    return counts.leaves != leaves * (WALKS / 2) || counts.inner != (TREE_NODES - leaves) * (WALKS / 2) ||
           sums.sum != direct_sum(&nodes[0]) * (WALKS / 2);
}

int main(void)
{
    return run_events() | run_sorts() << 1 | run_walks() << 2;
}
