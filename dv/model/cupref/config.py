# Keys that the model reads, with their defaults. Other keys pass through.
DEFAULTS = {
    "frames": "2",
    "seed": "1",
    "snr_db": "none",
    "mods": "qpsk",
    "zc_root": "25",
    "backoff": "32",
    "llr_scale": "64",
    "tx_epoch": "0",
    "wiener_set": "0",
    "decoy": "none",
}


def read(path):
    cfg = {}
    with open(path) as f:
        for line in f:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            key, _, value = line.partition(" ")
            cfg[key] = value.strip()
    return cfg


def with_defaults(cfg):
    full = dict(DEFAULTS)
    full.update(cfg)
    return full


def write(path, cfg):
    with open(path, "w") as f:
        for key, value in cfg.items():
            f.write(f"{key} {value}\n")


def as_list(value, kind=str):
    return [kind(v) for v in value.replace(",", " ").split()]


CHAIN_PREFIX = "satb_"


def chains(cfg):
    return int(cfg.get("chains", "1"))


def chain_view(cfg, chain):
    """The case as chain c reads it: chain 1 takes satb_X in place of X where given."""
    if chain == 0:
        return dict(cfg)
    view = {k: v for k, v in cfg.items() if not k.startswith(CHAIN_PREFIX)}
    view["seed"] = str(int(cfg.get("seed", DEFAULTS["seed"])) + 1)
    view.update({k[len(CHAIN_PREFIX):]: v for k, v in cfg.items() if k.startswith(CHAIN_PREFIX)})
    return view


def record(name, chain):
    """File name of a per-chain record: chain 1 puts _1 before the extension."""
    if chain == 0:
        return name
    stem, dot, ext = name.rpartition(".")
    return f"{stem}_{chain}{dot}{ext}" if dot else f"{name}_{chain}"


def snr_db(cfg):
    value = cfg.get("snr_db", "none")
    return None if value in ("none", "") else float(value)
