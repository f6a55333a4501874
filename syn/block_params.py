#!/usr/bin/env python3
# ============================================================================
# block_params.py : parameters of a block's instances in its unit
# ============================================================================
import json
import subprocess
import sys


def instances(node, module, path, found):
    if isinstance(node, list):
        for item in node:
            instances(item, module, path, found)
        return
    if not isinstance(node, dict):
        return
    if node.get("isUninstantiated"):
        return
    name = node.get("name", "")
    kind = node.get("kind")
    if kind == "Instance":
        body = node.get("body")
        if not isinstance(body, dict):
            return
        path = f"{path}.{name}"
        if body.get("name") == module:
            params = tuple((member["name"], member["value"]) for member in body.get("members", [])
                           if member.get("kind") == "Parameter" and member.get("isPort"))
            found.setdefault(params, []).append(path)
            return
        instances(body.get("members", []), module, path, found)
        return
    if kind in ("GenerateBlock", "GenerateBlockArray") and name:
        path = f"{path}.{name}"
    elif node.get("branchKind") == "LoopIteration":
        path = f"{path}[{node.get('constructIndex')}]"
    for key, value in node.items():
        if key in ("members", "body"):
            instances(value, module, path, found)


def main():
    if len(sys.argv) < 4 or "--" not in sys.argv:
        sys.exit("usage: block_params.py TOP MODULE [KEY=VALUE...] -- SLANG_ARGUMENTS...")
    split = sys.argv.index("--")
    top, module = sys.argv[1:3]
    overrides = [argument for pair in sys.argv[3:split] for argument in ("-G", pair)]
    command = ["slang", "-q", "--ignore-unknown-modules", "--top", top, *overrides, *sys.argv[split + 1:], "--ast-json", "-"]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"block_params.py: slang failed on {top}\n{result.stderr[-2000:]}")
    found = {}
    instances(json.loads(result.stdout)["design"], module, "", found)
    if not found:
        sys.exit(f"block_params.py: no instance of {module} in {top}")

    # One macro serves every instance, so they must agree
    if len(found) > 1:
        lines = [f"  {' '.join(f'{k}={v}' for k, v in params)}: {' '.join(paths)}"
                 for params, paths in found.items()]
        sys.exit(f"block_params.py: instances of {module} in {top} differ\n" + "\n".join(lines))
    params = next(iter(found))
    print(" ".join(f"{key} {value}" for key, value in params))


if __name__ == "__main__":
    main()
