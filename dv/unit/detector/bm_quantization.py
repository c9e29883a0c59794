#!/usr/bin/env python3
"""Bit error rate of the detector's branch-metric quantization against exact metrics.

Usage: bm_quantization.py <bits> <sigma> [<sigma> ...]

PR(3,4,4,3) with minimum run 3, levels as the detector sees them (largest 56),
white Gaussian noise of the given sigma in sample LSBs. Both detectors are
hard-decision Viterbi over the same pruned trellis with a best-state decision at
depth 48. One uses unrounded samples and exact squared errors, the other 8-bit
samples and the clipped, shifted branch metric of the detector specification.
"""

import itertools
import sys

import numpy as np

def allowed(bits, r):
    runs=[len(list(g)) for _,g in itertools.groupby(bits)]
    return all(x>=r for x in runs[1:-1])
r=3; D=48
states=[v for v in range(16) if allowed([(v>>(3-i))&1 for i in range(4)],r)]
idx={v:i for i,v in enumerate(states)}
br=[z for z in range(32) if allowed([(z>>(4-i))&1 for i in range(5)],r)]
taps=(3,4,4,3,0)
def lev(z): return 4*sum(t*(2*((z>>i)&1)-1) for i,t in enumerate(taps))
pred=[[ (idx[z>>1], lev(z)) for z in br if (z&15)==s] for s in states]
L=len(states)
P=max(len(p) for p in pred)
pidx=np.zeros((L,P),int); plev=np.zeros((L,P)); pval=np.zeros((L,P),bool)
for s in range(L):
    for c,(p,lv) in enumerate(pred[s]): pidx[s,c]=p; plev[s,c]=lv; pval[s,c]=True
newbit=np.array([v&1 for v in states])
def viterbi(y, bmfun):
    n=len(y); pm=np.zeros(L); surv=np.zeros((L,D),np.int8); out=np.zeros(n,np.int8)
    for k in range(n):
        bm=bmfun(y[k], plev)
        cand=np.where(pval, pm[pidx]+bm, np.inf)
        w=np.argmin(cand,axis=1)
        pm=cand[np.arange(L),w]
        surv=np.concatenate([surv[pidx[np.arange(L),w],1:], newbit[:,None]],axis=1)
        b=np.argmin(pm)
        if k>=D-1: out[k-D+1]=surv[b,0]
    return out
fl=lambda y,lv:(y-lv)**2
def q(y,lv):
    m=np.minimum(np.abs(y-lv),63); return np.floor(m*m/8)
rng=np.random.default_rng(5)
N=int(sys.argv[1]) if len(sys.argv)>1 else 100000
bits=[];b=0
while len(bits)<N+10: bits+=[b]*int(rng.integers(3,9)); b^=1
bits=np.array(bits[:N])
clean=np.array([sum(4*t*(2*(bits[k-i] if k-i>=0 else 0)-1) for i,t in enumerate(taps)) for k in range(N)],float)
snr_ref=None
for sigma in [float(s) for s in sys.argv[2:]]:
    noise=rng.standard_normal(N)*sigma
    yf=clean+noise
    yq=np.clip(np.round(yf),-128,127)
    ef=np.mean(viterbi(yf,fl)[100:N-D]!=bits[100:N-D])
    eq=np.mean(viterbi(yq,q)[100:N-D]!=bits[100:N-D])
    print(f"sigma {sigma:.2f} snr {20*np.log10(56/sigma):.2f} dB  float BER {ef:.2e}  bit-true BER {eq:.2e}",flush=True)
