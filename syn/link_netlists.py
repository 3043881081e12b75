#!/usr/bin/env python3
"""usage: link_netlists.py OUTDIR TOP_NETLIST UNIT[:INDEX]=NETLIST ...

Every module of a unit netlist gets the netlist's tag as a suffix, because units
synthesized apart can hold different modules of one name. A black box of the top
netlist is bound to the netlist of its type, and for an indexed type to the one
whose index is the first [N] of the parent module and instance name."""
import os
import re
import sys

MODULE = re.compile(r'^module (\\\S+|[A-Za-z_][\w$]*)\s*\(')
CELL = re.compile(r'^(\s+)(\\\S+|[A-Za-z_][\w$]*)(\s+)(\\\S+|[A-Za-z_][\w$]*)(\s*\()')
MODULE_ANYWHERE = re.compile(r'^module (\\\S+|[A-Za-z_][\w$]*)\s*\(', re.M)
INDEX = re.compile(r'\[(\d+)\]')


def renamed(name, tag):
    # an escaped name ends at the space that follows it
    return name + '__' + tag


def rename_unit(path, out_path, tag, top_name):
    with open(path) as netlist:
        text = netlist.read().split('\n')
    names = {match.group(1) for match in map(MODULE.match, text) if match}
    if top_name.split('__')[0] not in names:
        sys.exit(f'link_netlists: {path} has no module {top_name.split("__")[0]}')
    new = {name: renamed(name, tag) for name in names}
    new[top_name.split('__')[0]] = top_name
    with open(out_path, 'w') as out:
        for line in text:
            match = MODULE.match(line)
            if match:
                line = 'module ' + new[match.group(1)] + line[match.end(1):]
            else:
                match = CELL.match(line)
                if match and match.group(2) in new:
                    line = match.group(1) + new[match.group(2)] + line[match.end(2):]
            out.write(line + '\n')


def main():
    outdir, top_path = sys.argv[1], sys.argv[2]
    units = {}
    for arg in sys.argv[3:]:
        key, path = arg.split('=', 1)
        name, _, index = key.partition(':')
        units.setdefault(name, {})[index or None] = path
    os.makedirs(outdir, exist_ok=True)

    with open(top_path) as netlist:
        text = netlist.read()
    modules = [(match.start(), match.group(1)) for match in MODULE_ANYWHERE.finditer(text)]
    # a black box is written with the parameters of its instance, which its netlist no longer has
    black_box = re.compile(r'^(\s+)(' + '|'.join(map(re.escape, units)) + r')\s+'
                           r'(?:#\((?:[^()]|\([^()]*\))*\)\s*)?(\\\S+|[A-Za-z_][\w$]*)(\s*\()',
                           re.M)
    bound = {}

    def bind(match):
        name, instance = match.group(2), match.group(3)
        parent = [module for position, module in modules if position < match.start()][-1]
        choices = units[name]
        if None in choices:
            index = None
            new_name = name
        else:
            found = INDEX.search(parent + ' ' + instance)
            index = found.group(1) if found else None
            if index not in choices:
                sys.exit(f'link_netlists: no netlist of {name} for {parent} {instance}')
            new_name = f'{name}__{index}'
        bound[new_name] = (choices[index], name if index is None else f'{name}_{index}')
        return match.group(1) + new_name + ' ' + instance + match.group(4)

    linked = black_box.sub(bind, text)

    # every unit netlist given must be bound, or the design would time a missing unit
    for name, choices in units.items():
        for index in choices:
            new_name = name if index is None else f'{name}__{index}'
            if new_name not in bound:
                sys.exit(f'link_netlists: no instance of {new_name} in {top_path}')

    with open(os.path.join(outdir, 'qs_ddrc.v'), 'w') as out:
        out.write(linked)
    print(os.path.join(outdir, 'qs_ddrc.v'))
    for new_name, (path, tag) in sorted(bound.items()):
        out_path = os.path.join(outdir, new_name + '.v')
        rename_unit(path, out_path, tag, new_name)
        print(out_path)


main()
