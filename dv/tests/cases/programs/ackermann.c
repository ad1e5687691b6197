/* Ackermann function and a deep tree walk, both well past the return stack depth */
#include "workload.h"

#define TREE_NODES 600

struct tree {
    struct tree *left;
    struct tree *right;
    uint32_t key;
};

static struct tree nodes[TREE_NODES];

__attribute__((noinline)) static uint32_t ackermann(uint32_t m, uint32_t n)
{
    if (m == 0)
        return n + 1;
    if (n == 0)
        return ackermann(m - 1, 1);
    return ackermann(m - 1, ackermann(m, n - 1));
}

static void tree_insert(struct tree *root, struct tree *item)
{
    for (;;) {
        struct tree **link = item->key < root->key ? &root->left : &root->right;
        if (!*link) {
            *link = item;
            return;
        }
        root = *link;
    }
}

__attribute__((noinline)) static uint32_t tree_depth(const struct tree *node)
{
    if (!node)
        return 0;
    uint32_t left = tree_depth(node->left);
    uint32_t right = tree_depth(node->right);
    return 1 + (left > right ? left : right);
}

__attribute__((noinline)) static uint32_t tree_sum(const struct tree *node, uint32_t *previous)
{
    if (!node)
        return 0;
    uint32_t sum = tree_sum(node->left, previous);
    if (node->key < *previous)
        return 0x80000000u;
    *previous = node->key;
    return sum + node->key + tree_sum(node->right, previous);
}

int main(void)
{
    uint32_t seed = 0xace0face;
    uint32_t expected = 0;
    uint32_t previous = 0;

    if (ackermann(2, 3) != 9 || ackermann(3, 3) != 61)
        return 1;

    /* Keys drift upward so the tree grows long right spines */
    for (int i = 0; i < TREE_NODES; i++) {
        nodes[i].key = (uint32_t)i * 8 + (next_random(&seed) & 0x3ff);
        expected += nodes[i].key;
        if (i > 0)
            tree_insert(&nodes[0], &nodes[i]);
    }

    if (tree_depth(&nodes[0]) < 24)
        return 1;
    return tree_sum(&nodes[0], &previous) != expected;
}
