#include <stdint.h>

#define NODES 96
#define TREE 40

struct node {
    struct node *next;
    int64_t value;
};

struct tree {
    struct tree *left, *right;
    int32_t key;
};

volatile uint32_t stride = 37;
struct node nodes[NODES];
struct tree trees[TREE];

__attribute__((noinline)) static struct node *build(uint32_t step)
{
    /* visit order is a permutation because step and NODES are coprime */
    uint32_t index = 0;
    struct node *head = &nodes[0];

    for (int i = 0; i < NODES; i++) {
        uint32_t next = (index + step) % NODES;
        nodes[index].value = i;
        nodes[index].next = i == NODES - 1 ? 0 : &nodes[next];
        index = next;
    }
    return head;
}

__attribute__((noinline)) static int64_t walk(const struct node *p)
{
    int64_t sum = 0;

    while (p) {
        sum += p->value;
        p = p->next;
    }
    return sum;
}

__attribute__((noinline)) static struct tree *insert(struct tree *root, struct tree *item)
{
    struct tree **link = &root;

    while (*link)
        link = item->key < (*link)->key ? &(*link)->left : &(*link)->right;
    *link = item;
    return root;
}

__attribute__((noinline)) static int depth_of(const struct tree *root, int32_t key)
{
    int depth = 0;

    while (root && root->key != key) {
        root = key < root->key ? root->left : root->right;
        depth++;
    }
    return root ? depth : -1;
}

int main(void)
{
    struct node *head = build(stride);

    for (int round = 0; round < 4; round++)
        if (walk(head) != (int64_t)NODES * (NODES - 1) / 2)
            return 1;

    struct tree *root = 0;
    for (int i = 0; i < TREE; i++) {
        trees[i].key = (int32_t)((i * 17u) % TREE);
        trees[i].left = trees[i].right = 0;
        root = insert(root, &trees[i]);
    }
    for (int32_t key = 0; key < TREE; key++)
        if (depth_of(root, key) < 0)
            return 2;
    if (depth_of(root, TREE + 5) != -1)
        return 3;
    return 0;
}
