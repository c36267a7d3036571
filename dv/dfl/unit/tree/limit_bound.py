#!/usr/bin/env python3
# ============================================================================
# limit_bound.py : length-limit cycle bounds of the code builders
# ============================================================================

import sys
import time

CLEN_SYMS = 19
CLEN_LIMIT = 7
CLEN_TOTAL = 286 + 30
LITLEN_SYMS = 286
DIST_SYMS = 30
LIMIT = 15

# Largest cycle counts of the limit phase, last cycle included
CLEN_CYCLES = 6
LITLEN_4K_OVERFLOW = 24

# Code-length counts that reach the worst profile
CLEN_WORST = [1] * 13 + [9, 14, 23, 37, 60, 97]


def fib(n):
    a, b = 0, 1
    for _ in range(n):
        a, b = b, a + b
    return a


# ============================================================================
# Limit phase of the builder
# ============================================================================

# Steps at LIMIT-1 go together, and a step at LIMIT-2 takes up to two more.
def limit_cycles(bl_count, overflow, limit):
    bl = list(bl_count)
    cycles = 1
    while overflow > 0:
        found = [k for k in range(1, limit) if bl[k]]
        if not found:
            break
        k = max(found)
        if k == limit - 1:
            steps = min(bl[k], (overflow + 1) // 2)
            bl[k] -= steps
            bl[limit] += steps
            drop = 2 * steps
        elif k == limit - 2:
            follow = 2 if overflow > 4 else 1 if overflow > 2 else 0
            bl[k] -= 1
            bl[k + 1] += 2 - follow
            bl[limit] += follow - 1
            drop = 2 * (1 + follow)
        else:
            bl[k] -= 1
            bl[k + 1] += 2
            bl[limit] -= 1
            drop = 2
        overflow = overflow - drop if overflow > drop else 0
        cycles += 1
    return cycles


def cycle_bound(overflow, limit):
    return overflow // 4 + (limit + 3) // 2


# ============================================================================
# Depth profiles
# ============================================================================

# Leaves per depth of every full binary tree with 2 to max_leaves leaves
def profiles(max_leaves):
    found = []

    def extend(slots, used, profile):
        if slots == 0:
            found.append(tuple(profile))
            return
        for leaves in range(slots + 1):
            inner = slots - leaves
            if used + leaves + 2 * inner > max_leaves:
                continue
            extend(2 * inner, used + leaves, profile + [leaves])

    extend(2, 0, [])
    return found


# A count total below this floor cannot give the profile. Every node weighs
# at least as much as any deeper node, and a node at depth d at least as much
# as its larger child plus that child's sibling.
def count_floor(profile):
    depth = len(profile)
    leaves = [0] + list(profile)
    nodes = [0] * (depth + 2)
    total = [0] * (depth + 2)
    heaviest = [0] * (depth + 3)
    nodes[depth] = leaves[depth]
    total[depth] = leaves[depth]
    heaviest[depth] = 1
    for d in range(depth - 1, 0, -1):
        nodes[d] = nodes[d + 1] // 2 + leaves[d]
        total[d] = total[d + 1] + leaves[d] * heaviest[d + 1]
        heaviest[d] = max(heaviest[d + 1] + heaviest[d + 2], -(-total[d] // nodes[d]))
    return total[1]


# Leaves per depth of the two-queue tree, the leaf taken on equal weights
def depth_profile(counts):
    leaves = sorted(count for count in counts if count)
    weight = list(leaves)
    parent = [None] * len(leaves)
    leaf, node = 0, len(leaves)

    def take():
        nonlocal leaf, node
        if leaf < len(leaves) and (node >= len(weight) or weight[leaf] <= weight[node]):
            leaf += 1
            return leaf - 1
        node += 1
        return node - 1

    while (len(leaves) - leaf) + (len(weight) - node) > 1:
        a, b = take(), take()
        parent.append(None)
        parent[a] = parent[b] = len(weight)
        weight.append(weight[a] + weight[b])
    depth = [0] * len(weight)
    for n in range(len(weight) - 2, -1, -1):
        depth[n] = depth[parent[n]] + 1
    profile = [0] * max(depth[:len(leaves)])
    for n in range(len(leaves)):
        profile[depth[n] - 1] += 1
    return tuple(profile)


def limit_start(profile, limit):
    depth = len(profile)
    leaves = [0] + list(profile)
    nodes = [0] * (depth + 2)
    nodes[depth] = leaves[depth]
    for d in range(depth - 1, 0, -1):
        nodes[d] = nodes[d + 1] // 2 + leaves[d]
    bl_count = [0] * (limit + 1)
    for d in range(1, depth + 1):
        bl_count[min(d, limit)] += leaves[d]
    return bl_count, sum(nodes[limit + 1:depth + 1])


# ============================================================================
# Overflow of the larger alphabets
# ============================================================================

# Nodes deeper than the limit, over trees of at most syms leaves and a count
# total of at most total. Each node at depth limit+1 heads a subtree, and a
# node above them has one or two such heads below its children. A state is
# the least weight, larger child weight and leaf count of a node for a given
# overflow below it. A node with one head below has a sibling outside that
# weighs at least the larger child of the head's side, and a node at depth d
# of weight w and larger child c needs a total of F(d+1) w + F(d) c at least.
def max_overflow(limit, syms, total):
    def fits(height, state):
        weight, child, used = state
        depth = limit + 1 - height
        if depth == 0:
            return weight <= total and used <= syms
        return fib(depth + 1) * weight + fib(depth) * child <= total and used + depth <= syms

    def pareto(states):
        kept = []
        for state in sorted(set(states)):
            if not any(k[1] <= state[1] and k[2] <= state[2] for k in kept):
                kept.append(state)
        return kept

    heads = {}
    for leaves in range(1, syms + 1):
        state = (leaves, (leaves + 1) // 2 if leaves > 1 else 0, leaves)
        if fits(0, state):
            heads[2 * leaves - 1] = [state]

    level = heads
    for height in range(1, limit + 2):
        joined = {}
        keys = sorted(level)
        for i, left in enumerate(keys):
            for right in keys[i:]:
                for a in level[left]:
                    for b in level[right]:
                        state = (a[0] + b[0], max(a[0], b[0]), a[2] + b[2])
                        if fits(height, state):
                            joined.setdefault(left + right, []).append(state)
        if height >= 2:
            for overflow, states in level.items():
                for weight, child, used in states:
                    state = (weight + max(child, 1), weight, used + 1)
                    if fits(height, state):
                        joined.setdefault(overflow, []).append(state)
        level = {overflow: pareto(states) for overflow, states in joined.items()}
    return max(level) if level else 0


# ============================================================================
# Checks
# ============================================================================

def main():
    failures = 0
    start = time.time()

    # Code-length alphabet: every depth profile that a count total of 316 allows
    worst = (0, 0, None)
    checked = 0
    for profile in profiles(CLEN_SYMS):
        if count_floor(profile) > CLEN_TOTAL:
            continue
        checked += 1
        bl_count, overflow = limit_start(profile, CLEN_LIMIT)
        cycles = limit_cycles(bl_count, overflow, CLEN_LIMIT)
        if cycles > cycle_bound(overflow, CLEN_LIMIT):
            print("FAIL profile %s: %d cycles above the bound" % (profile, cycles))
            failures += 1
        if (cycles, overflow) > worst[:2]:
            worst = (cycles, overflow, profile)
    print("code-length alphabet: %d depth profiles, worst %d cycles (overflow %d, profile %s)"
          % (checked, worst[0], worst[1], worst[2]))
    if worst[0] > CLEN_CYCLES:
        print("FAIL code-length limit cycles above %d" % CLEN_CYCLES)
        failures += 1
    reached = depth_profile(CLEN_WORST)
    cycles = limit_cycles(*limit_start(reached, CLEN_LIMIT), CLEN_LIMIT)
    print("code-length counts %s (total %d): %d cycles, profile %s"
          % (CLEN_WORST, sum(CLEN_WORST), cycles, reached))
    if cycles != worst[0] or sum(CLEN_WORST) > CLEN_TOTAL:
        print("FAIL the worst code-length counts do not reach the worst profile")
        failures += 1

    # Larger alphabets, counts of one block
    for name, syms, total, most in (("literal/length, 4 KiB", LITLEN_SYMS, 4097, LITLEN_4K_OVERFLOW),
                                    ("distance, 4 KiB", DIST_SYMS, 4096 // 3, 0)):
        overflow = max_overflow(LIMIT, syms, total)
        print("%s: overflow at most %d, limit cycles at most %d"
              % (name, overflow, cycle_bound(overflow, LIMIT) if overflow else 1))
        if overflow > most:
            print("FAIL %s overflow above %d" % (name, most))
            failures += 1

    print("%.1f s\n%s" % (time.time() - start, "FAIL" if failures else "PASS"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
