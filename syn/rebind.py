#!/usr/bin/env python3
# =============================================================================
# rebind.py : bind unit instances to their own netlists
# =============================================================================

import re
import sys

# arguments: top netlist in, netlist out, then one word a unit netlist, either
# a plain module name or module=Parameter, whose netlists are named
# <module>_<parameter without Id, lower case><value>
source, target, *units = sys.argv[1:]
parameter = {}
for unit in units:
    module, _, name = unit.partition("=")
    parameter[module] = name

text = open(source).read()
instance = re.compile(r"^  (\S+) (?:#\((.*?)\n  \) )?(\S+)\s+\(", re.M | re.S)
bound = {}
errors = []


def rebind(match):
    module, params, name = match.groups()
    if module not in parameter:
        return match.group(0)
    netlist = module
    if parameter[module]:
        value = re.search(r"\.%s\(32'b([01]+)\)" % parameter[module], params or "")
        if not value:
            errors.append("%s has no %s" % (name, parameter[module]))
            return match.group(0)
        netlist = "%s_%s%d" % (module, parameter[module][:-2].lower(), int(value.group(1), 2))
    bound.setdefault(netlist, []).append(name)
    return "  %s %s (" % (netlist, name)


text = instance.sub(rebind, text)

# every unit netlist is used by exactly one instance
for netlist, names in sorted(bound.items()):
    print("%-28s %s" % (netlist, " ".join(names)))
    if len(names) != 1:
        errors.append("%s bound %d times" % (netlist, len(names)))
if re.search(r"^  \S+ #\(", text, re.M):
    errors.append("a parameterized instance is left")
for error in errors:
    print("rebind: " + error, file=sys.stderr)
if errors:
    sys.exit(1)
open(target, "w").write(text)
