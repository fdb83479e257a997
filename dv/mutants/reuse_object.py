#!/usr/bin/env python3
"""Compiler wrapper for mutant builds, set as Verilator's OBJCACHE.

A mutant's build folder starts as a copy of the unchanged build. When every
generated file that an object was compiled from (its .d list) is the same in
both folders, the unchanged object is kept; otherwise the compiler runs.
"""
import filecmp
import os
import sys


def output_of(arguments):
    if '-o' in arguments:
        return arguments[arguments.index('-o') + 1]
    sources = [a for a in arguments if a.endswith(('.cpp', '.cc', '.c'))]
    if len(sources) == 1:
        return os.path.splitext(os.path.basename(sources[0]))[0] + '.o'
    return None


def dependencies(path):
    with open(path) as handle:
        text = handle.read().replace('\\\n', ' ')
    words = text.split(':', 1)[1].split() if ':' in text else []
    return [w for w in words if w]


def reusable(output):
    base_root = os.environ.get('LG_REUSE_BASE')
    copy_root = os.environ.get('LG_REUSE_COPY')
    if not base_root or not copy_root:
        return False
    here = os.getcwd()
    relative = os.path.relpath(here, copy_root)
    if relative.startswith('..'):
        return False
    base = os.path.join(base_root, relative)
    depend = os.path.splitext(output)[0] + '.d'
    if not (os.path.exists(os.path.join(base, output)) and os.path.exists(os.path.join(base, depend))):
        return False
    for name in dependencies(os.path.join(base, depend)):
        if os.path.isabs(name) and not name.startswith(here + os.sep):
            continue
        local = os.path.relpath(name, here) if os.path.isabs(name) else name
        if not same(local, os.path.join(base, local)):
            return False
    return True


def same(path, base_path):
    """Equal apart from the tree's own path, which Verilator writes into messages."""
    if not os.path.exists(path):
        return False
    if filecmp.cmp(path, base_path, shallow=False):
        return True
    copy_root, base_root = os.environ.get('LG_REUSE_ROOTS', os.pathsep).split(os.pathsep, 1)
    if not copy_root:
        return False
    with open(path, 'rb') as one, open(base_path, 'rb') as other:
        return one.read().replace(copy_root.encode(), base_root.encode()) == other.read()


def main():
    arguments = sys.argv[1:]
    output = output_of(arguments)
    if output and reusable(output):
        base = os.path.join(os.environ['LG_REUSE_BASE'],
                            os.path.relpath(os.getcwd(), os.environ['LG_REUSE_COPY']))
        depend = os.path.splitext(output)[0] + '.d'
        for name in (output, depend):
            with open(os.path.join(base, name), 'rb') as source, open(name + '.tmp', 'wb') as target:
                target.write(source.read())
            os.replace(name + '.tmp', name)
        return 0
    os.execvp(arguments[0], arguments)


if __name__ == '__main__':
    sys.exit(main())
