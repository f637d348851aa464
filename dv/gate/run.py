#!/usr/bin/env python3
import argparse
import os
import re
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
BUILD_SHAPE = {"small": (2, 2), "large": (4, 4)}
CONTROL_NAME = re.compile(
    r"(valid|ready|last|first|irq|resp|apply|run|free|reserve|active|abort|fail|admit|tuser)$|^ev_")
MAX_CONTROL_WIDTH = 8
TOP = "agc_top"
TOP_CHECKER = "dv/gate/agc_known_chk.sv"
PORT_TRACE = "dv/gate/agc_port_trace.sv"
COVER_BIND = "dv/tb/agc_cover.sv"
SLIP_MONITOR_KEYS = {"slips", "slip_mismatches", "slip_edge_hits"}


class GateError(Exception):
    pass


def read_flist(path):
    items = []
    with open(os.path.join(ROOT, path)) as handle:
        for line in handle:
            line = line.split("//", 1)[0].strip()
            if line:
                items.append(line)
    return items


def parse_tag(tag):
    parts = tag.split(".")
    params = {}
    for part in parts[1:]:
        name, _, value = part.partition("-")
        params[name] = value
    return parts[0], params


# RTL PARAMETERS
def rtl_parameters(module):
    with open(os.path.join(ROOT, "rtl", module + ".v")) as handle:
        text = handle.read()
    header = re.search(r"module\s+" + module + r"\s*#\s*\((.*?)\)\s*\(", text, re.S)
    params = {}
    if header:
        body = re.sub(r"//[^\n]*", "", header.group(1))
        for name, value in re.findall(r"parameter\s+(\w+)\s*=\s*([^,]+)", body):
            params[name] = value.strip()
    return params


# NETLIST
def netlist_modules(path):
    modules = []
    with open(path) as handle:
        for line in handle:
            found = re.match(r"\s*module\s+(\w+)", line)
            if found:
                modules.append(found.group(1))
    return modules


def netlist_ports(path, module):
    ports = {}
    inside = False
    with open(path) as handle:
        for line in handle:
            if re.match(r"\s*module\s+" + module + r"\b", line):
                inside = True
                continue
            if not inside:
                continue
            found = re.match(r"\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;", line)
            if found:
                width = abs(int(found.group(2)) - int(found.group(3))) + 1 if found.group(2) else 1
                ports[found.group(4)] = (found.group(1), width)
            elif re.match(r"\s*(wire|assign|endmodule|[A-Za-z]\w*\s+\w+\s*\()", line):
                break
    if not ports:
        raise GateError(f"no port declarations of {module} in {path}")
    return ports


def copy_netlist(source, target, module, built_params):
    # The top passes its parameters to the unit, so the copy declares them with the values
    # that synthesis used and stops the run if the instance asks for others.
    declared = ", ".join(f"parameter {name} = {value}" for name, value in built_params.items())
    check = " || ".join(f"{name} != {value}" for name, value in built_params.items())
    header_done = False
    in_module = False
    with open(source) as src, open(target, "w") as dst:
        for line in src:
            if not header_done and re.match(r"\s*module\s+" + module + r"\s*\(", line):
                if declared:
                    line = re.sub(r"module\s+" + module + r"\s*\(", f"module {module} #({declared}) (", line, 1)
                header_done = True
                in_module = True
            elif in_module and line.strip() == "endmodule":
                if check:
                    dst.write(f"  initial if ({check}) $fatal(1, \"{module}: netlist built for "
                              f"{', '.join(f'{n}={v}' for n, v in built_params.items())}\");\n")
                in_module = False
            dst.write(line)
    if not header_done:
        raise GateError(f"{source} has no module {module}")


# CHECKERS
def bind_statements(text):
    return [(m.group(1), m.start(), m.end())
            for m in re.finditer(r"^bind\s+(\w+)\b.*?^\);", text, re.S | re.M)]


def binds_on_ports(statement, ports, params):
    # Every name in the parameter values and connections must be a port or a parameter
    # of the netlist module.
    body = statement.split("(", 1)[1]
    body = re.sub(r"`\w+", "", body)
    body = re.sub(r"\d+'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ]+", "", body)
    names = set(re.findall(r"(?<![.\w'])([A-Za-z_]\w*)", body))
    instance = re.search(r"\)\s*(\w+)\s*\(", statement)
    names.discard(instance.group(1) if instance else "")
    return all(name in ports or name in params for name in names)


def prepare_checkers(items, out_dir, gate_modules, ports, params, notes):
    result = []
    for item in items:
        # The cover points bind to wires inside agc_top, which a netlist of the top lacks.
        if not (item.startswith("dv/checkers/") or item == COVER_BIND):
            result.append(item)
            continue
        with open(os.path.join(ROOT, item)) as handle:
            text = handle.read()
        kept_text = text
        changed = False
        for target, start, end in reversed(bind_statements(text)):
            if target not in gate_modules:
                continue
            statement = text[start:end]
            checker = statement.split()[2]
            if binds_on_ports(statement, ports.get(target, {}), params.get(target, {})):
                notes.append(f"bound on netlist ports: {checker} to {target}")
                continue
            kept_text = kept_text[:start] + kept_text[end:]
            changed = True
            notes.append(f"left out: {checker} (reads signals inside {target})")
        if changed:
            path = os.path.join(out_dir, os.path.basename(item))
            with open(path, "w") as handle:
                handle.write(kept_text)
            result.append(os.path.relpath(path, ROOT))
        else:
            result.append(item)
    return result


def write_unit_bind(path, module, ports):
    # A first, last or user output pairs with the valid of the same prefix and counts only
    # on its beats. Every other control output must be known in every cycle.
    outputs = {name: width for name, (direction, width) in ports.items() if direction == "output"}
    groups = {}
    for name, width in outputs.items():
        found = re.match(r"(.*?)t?valid$", name)
        if found:
            groups[name] = [other for other, other_width in outputs.items()
                            if other != name and other_width == width and other.startswith(found.group(1))
                            and re.search(r"(first|last|user)$", other[len(found.group(1)):])]
    paired = {other for members in groups.values() for other in members}
    always = [name for name in outputs
              if CONTROL_NAME.search(name) and outputs[name] <= MAX_CONTROL_WIDTH and name not in paired]
    if not always:
        raise GateError(f"{module} has no control outputs to check")

    concat = "{" + ", ".join(always) + "}"
    text = (f"bind {module} agc_known_chk #(\n"
            f"    .WIDTH($bits({concat})),\n"
            f"    .NAME (\"{module}\")\n"
            f") u_agc_known_chk (\n"
            f"    .clk    (clk),\n"
            f"    .rst_n  (rst_n),\n"
            f"    .signals({concat})\n"
            f");\n")
    for valid, members in groups.items():
        if not members:
            continue
        text += (f"\nbind {module} agc_known_when_chk #(\n"
                 f"    .LANES({outputs[valid]}),\n"
                 f"    .COUNT({len(members)}),\n"
                 f"    .NAME (\"{module}.{valid}\")\n"
                 f") u_agc_known_{valid}_chk (\n"
                 f"    .clk  (clk),\n"
                 f"    .rst_n(rst_n),\n"
                 f"    .valid({valid}),\n"
                 f"    .data ({{{', '.join(members)}}})\n"
                 f");\n")
    with open(path, "w") as handle:
        handle.write(text)
    return re.findall(r'\.NAME \("([^"]+)"\)', text), len(always) + len(paired)


# ONE RUN
def file_list(args, out_dir, tags):
    gate_modules = {}
    ports = {}
    params = {}
    units = []
    sources = []
    for tag in tags:
        module, tag_params = parse_tag(tag)
        if module == TOP:
            # The whole top's folder is named after the build, whose shape synthesis used.
            if tag != f"{TOP}.{args.build}":
                raise GateError(f"{tag} is not the whole top of the {args.build} build")
            tag_params = dict(zip(("NUM_CHAINS", "NUM_STREAMS"), map(str, BUILD_SHAPE[args.build])))
        netlist = os.path.join(ROOT, args.syn_root, tag, module + ".v")
        if not os.path.exists(netlist):
            raise GateError(f"missing netlist {os.path.relpath(netlist, ROOT)}")
        modules = netlist_modules(netlist)
        if module not in modules:
            raise GateError(f"{os.path.relpath(netlist, ROOT)} has no module {module}")
        built = rtl_parameters(module)
        for name, value in tag_params.items():
            if name not in built:
                raise GateError(f"{module} has no parameter {name}")
            built[name] = value
        copy = os.path.join(out_dir, module + ".v")
        copy_netlist(netlist, copy, module, built)
        for name in modules:
            gate_modules[name] = copy
            ports[name] = netlist_ports(netlist, name)
            params[name] = {}
        params[module] = built
        units.append(module)
        sources.append(os.path.relpath(copy, ROOT))

    rtl = [item for item in read_flist("rtl/agc.f")
           if not (item.endswith(".v") and os.path.basename(item)[:-2] in gate_modules)]
    items = []
    for item in read_flist("dv/tb/tb.f"):
        items.extend(rtl if item == "-f rtl/agc.f" else [item])
    notes = []
    items = prepare_checkers(items, out_dir, gate_modules, ports, params, notes)

    items.extend([TOP_CHECKER, PORT_TRACE])
    with open(os.path.join(ROOT, TOP_CHECKER)) as handle:
        checks = re.findall(r'\.NAME \("([^"]+)"\)', handle.read())
    # The top's ports are checked by TOP_CHECKER, and the units kept in a whole-top netlist
    # are checked at their ports like unit netlists.
    known_units = [module for module in units if module != TOP]
    if TOP in units:
        known_units += [module for module in args.known_units if module in gate_modules]
    for module in known_units:
        bind = os.path.join(out_dir, module + "_known_bind.sv")
        names, outputs = write_unit_bind(bind, module, ports[module])
        checks.extend(names)
        notes.append(f"known-check on {module}: {outputs} control outputs")
        items.append(os.path.relpath(bind, ROOT))
    items.extend(sources)
    for cell_file in args.cells:
        if not os.path.isfile(cell_file):
            raise GateError(f"missing cell models {cell_file}")
        items.append(args.sim_library.format(file=cell_file))

    bound, idle = checker_instances(items, gate_modules)
    notes.append("checkers bound: " + ", ".join(bound))
    if idle:
        notes.append("checkers without an instance (their module is inside a netlist): " + ", ".join(idle))

    flist = os.path.join(out_dir, "files.f")
    with open(flist, "w") as handle:
        handle.write("\n".join(items) + "\n")
    return os.path.relpath(flist, ROOT), sorted(gate_modules), checks, notes


def instantiated(path, netlist):
    pattern = r"^\s*(agc_\w+)\s+(?:#|\\|\w)" if netlist else r"^\s*(agc_\w+)\s*(?:#\s*\(|\w+\s*\()"
    with open(path) as handle:
        return set(re.findall(pattern, handle.read(), re.M))


def checker_instances(items, gate_modules):
    # Modules reachable from the top, each read from its netlist copy or its RTL file
    reachable = set()
    pending = ["agc_top"]
    while pending:
        module = pending.pop()
        if module in reachable:
            continue
        reachable.add(module)
        if module in gate_modules:
            children = instantiated(gate_modules[module], True)
        elif os.path.exists(os.path.join(ROOT, "rtl", module + ".v")):
            children = instantiated(os.path.join(ROOT, "rtl", module + ".v"), False)
        else:
            children = set()
        pending.extend(children - reachable)

    bound, idle = [], []
    for item in items:
        if not item.endswith(".sv") or not os.path.exists(os.path.join(ROOT, item)):
            continue
        with open(os.path.join(ROOT, item)) as handle:
            text = handle.read()
        for target, start, end in bind_statements(text):
            label = f"{text[start:end].split()[2]} on {target}"
            (bound if target in reachable else idle).append(label)
    return sorted(set(bound)), sorted(set(idle))


def run_one(args, name, tags, case_dir, reference):
    out_dir = os.path.join(ROOT, args.out, args.case, name)
    os.makedirs(out_dir, exist_ok=True)
    log_path = os.path.join(out_dir, "log.txt")
    result_path = os.path.join(out_dir, "result.txt")
    trace_path = os.path.join(out_dir, "trace.txt")
    for path in (result_path, trace_path):
        if os.path.exists(path):
            os.remove(path)
    flist, modules, expected_checks, notes = file_list(args, out_dir, tags)

    nc, ns = BUILD_SHAPE[args.build]
    defines = [("AGC_NC", nc), ("AGC_NS", ns)]
    front_end_cells = "agc_front_end" in modules or TOP in modules
    if front_end_cells:
        defines.append(("AGC_NO_FRONT_END_PROBES", 1))
    define_text = " ".join(args.sim_define.format(name=n, value=v) for n, v in defines)
    plusargs = (f"+case_dir={case_dir} +result={os.path.relpath(result_path, ROOT)} "
                f"+port_trace={os.path.relpath(trace_path, ROOT)}")
    command = args.sim_template.format(flist=flist, top="tb_top", seed=args.seed,
                                       defines=define_text, plusargs=plusargs)
    command += " " + args.sim_gate

    start = time.time()
    with open(log_path, "w") as log:
        for note in notes:
            log.write(f"# {note}\n")
        log.write(f"$ {command}\n")
        log.flush()
        try:
            result = subprocess.run(shlex.split(command), cwd=ROOT, stdout=log,
                                    stderr=subprocess.STDOUT, timeout=args.timeout)
            code = result.returncode
        except subprocess.TimeoutExpired:
            code = None
    seconds = time.time() - start

    with open(log_path) as log:
        text = log.read()
    if code is None:
        return "FAIL", f"time-out after {args.timeout} s", seconds, log_path
    if code != 0:
        return "FAIL", f"simulator exit {code}", seconds, log_path
    if not re.search(r"^PASS " + re.escape(args.case) + r"\b", text, re.M) or re.search(r"^FAIL\b", text, re.M):
        return "FAIL", "no PASS line, or a FAIL line, in the log", seconds, log_path
    if not os.path.exists(result_path):
        return "FAIL", "no result.txt", seconds, log_path

    # Every known-check must have run and seen no unknown value.
    checks = {m.group(1): (int(m.group(2)), int(m.group(3)))
              for m in re.finditer(r"^known-check (\S+) width \d+ cycles (\d+) unknown (\d+)", text, re.M)}
    for name in expected_checks:
        if name not in checks:
            return "FAIL", f"no known-check line for {name}", seconds, log_path
    for name, (cycles, unknown) in checks.items():
        if cycles == 0 or unknown != 0:
            return "FAIL", f"known-check of {name}: {cycles} cycles, {unknown} unknown", seconds, log_path
    cycles = checks["agc_top"][0]

    if not os.path.exists(trace_path):
        return "FAIL", "no trace.txt", seconds, log_path
    with open(trace_path) as handle:
        trace = handle.read().splitlines()
    if not trace:
        return "FAIL", "trace.txt is empty", seconds, log_path

    # A netlist must give the RTL's transfers and figures cycle for cycle, except the
    # slip monitor's, which is left out with the front end.
    measured = read_result(result_path)
    if reference is not None:
        reference_result, reference_trace = reference
        skipped = SLIP_MONITOR_KEYS if front_end_cells else set()
        differ = [key for key in sorted(reference_result)
                  if key not in skipped and reference_result[key] != measured.get(key)]
        if differ:
            shown = ", ".join(f"{key} {measured.get(key)} against {reference_result.get(key)}"
                              for key in differ[:3])
            return "FAIL", f"result.txt differs from the RTL run: {shown}", seconds, log_path
        if trace != reference_trace:
            line = next((n for n, (a, b) in enumerate(zip(trace, reference_trace)) if a != b),
                        min(len(trace), len(reference_trace)))
            seen = trace[line] if line < len(trace) else "end of trace"
            return "FAIL", f"trace.txt line {line + 1} differs from the RTL run: {seen}", seconds, log_path
    return "PASS", f"{cycles} cycles out of reset, control outputs known, {len(trace)} transfers", \
        seconds, log_path


def read_result(path):
    values = {}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if len(words) == 2:
                values[words[0]] = words[1]
    return values


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="small", choices=sorted(BUILD_SHAPE))
    parser.add_argument("--case", required=True)
    parser.add_argument("--units", nargs="+", required=True,
                        help="synthesis folder names under --syn-root")
    parser.add_argument("--together", action="store_true",
                        help="also run every listed netlist in one top")
    parser.add_argument("--together-only", action="store_true",
                        help="run the RTL and every listed netlist in one top, not each alone")
    parser.add_argument("--known-units", nargs="*", default=[],
                        help="units kept in a whole-top netlist whose control outputs are checked")
    parser.add_argument("--syn-root", default="build/syn")
    parser.add_argument("--out", required=True)
    parser.add_argument("--cells", nargs="+", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--sim-template", required=True)
    parser.add_argument("--sim-define", required=True)
    parser.add_argument("--sim-library", required=True)
    parser.add_argument("--sim-gate", required=True)
    args = parser.parse_args()

    # CASE
    case_dir = os.path.join(args.out, "cases", args.case)
    os.makedirs(os.path.join(ROOT, case_dir), exist_ok=True)
    gen = subprocess.run(["python3", "dv/model/gen_case.py", "--case", args.case, "--build", args.build,
                          "--out", case_dir], cwd=ROOT, capture_output=True, text=True)
    if gen.returncode != 0:
        print(gen.stdout + gen.stderr)
        print(f"FAIL  case {args.case} not generated")
        return 1

    # The RTL runs first with the same settings, as the reference of every netlist run.
    runs = [("rtl", [])]
    if not args.together_only:
        runs += [(tag, [tag]) for tag in args.units]
    if args.together or args.together_only:
        runs.append(("together", list(args.units)))

    failed = 0
    total = 0.0
    reference = None
    for name, tags in runs:
        if name != "rtl" and reference is None:
            status, reason, seconds, log_path = "FAIL", "no passing RTL run to compare with", 0.0, "-"
        else:
            try:
                status, reason, seconds, log_path = run_one(args, name, tags, case_dir, reference)
            except (GateError, OSError) as error:
                status, reason, seconds, log_path = "FAIL", str(error), 0.0, "-"
        if name == "rtl" and status == "PASS":
            rtl_dir = os.path.join(ROOT, args.out, args.case, "rtl")
            with open(os.path.join(rtl_dir, "trace.txt")) as handle:
                reference = (read_result(os.path.join(rtl_dir, "result.txt")), handle.read().splitlines())
        total += seconds
        failed += status != "PASS"
        shown_log = os.path.relpath(log_path, ROOT) if log_path != "-" else "-"
        print(f"{status:5} {name}  {args.case}  {seconds:.1f} s  {reason}  log: {shown_log}", flush=True)
    print(f"{len(runs) - failed} passed, {failed} failed, {total:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
