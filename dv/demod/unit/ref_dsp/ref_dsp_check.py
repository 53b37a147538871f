#!/usr/bin/env python3
# =============================================================================
# ref_dsp_check.py : second implementation of the demodulator signal processing
# =============================================================================
"""Recompute the vectors of tb_oc_demod_ref_dsp_vectors and compare.

Usage: ref_dsp_check.py ref_dsp_vectors.txt. Exits 1 on any difference or on
a file without vectors.
"""
import math
import sys

A=[8192,4836,2555,1297,651,326,163,81,41,20,10,5,3,1]
def rnd(v): return math.floor(v+0.5) if v>=0 else -math.floor(-v+0.5)
K=1.0
for i in range(14): K*=math.sqrt(1+2**(-2*i))
G=[rnd(512*16*math.sqrt(2)*K*256/g) for g in range(128,256)]
LOG=[rnd(160*math.log10(1+(i+0.5)/64)) for i in range(64)]
COS=[rnd(2047*math.cos(2*math.pi*i/1024)) for i in range(1024)]
SIN=[rnd(2047*math.sin(2*math.pi*i/1024)) for i in range(1024)]
TAPS=[[0,256,0,0],[-5,247,16,-3],[-9,236,34,-5],[-12,224,52,-8],[-14,210,70,-10],[-15,195,89,-12],[-16,179,107,-14],[-16,162,126,-15],[-16,144,144,-16],[-15,126,162,-16],[-14,107,179,-16],[-12,89,195,-15],[-10,70,210,-14],[-8,52,224,-12],[-5,34,236,-9],[-3,16,247,-5]]
MU=[0,0,1,1,1,2,2,3,3,3,3,4,4,4,5,5,5,5,6,6,6,6,6,7,7,7,7,7,7,8,8,8,8]
EDGE=[-8,-8,-8,-8,-7,-6,-5,-4,-3,-3,-2,-1,0,0,1,1,2,2,3,3,4,4,5,5,5,6,6,6,7,7,7,8,8]
PULSE=[1024,1022,1017,1009,997,982,965,944,920]
def sat(v,n): return max(-(1<<(n-1)),min((1<<(n-1))-1,v))
def cordic(x,y,norm):
  h=0
  if norm:
    h=max(0,max(abs(x),abs(y)).bit_length()-15); x>>=h; y>>=h
  z=0
  if x<0: x,y,z=-x,-y,32768
  for i in range(14):
    if y>=0: x,y,z=x+(y>>i),y-(x>>i),z+A[i]
    else: x,y,z=x-(y>>i),y+(x>>i),z-A[i]
  z&=0xffff
  if z>=32768: z-=65536
  return z,x,h
def D(x):
  L=x.bit_length()-1
  i=((x>>(L-6)) if L>=6 else (x<<(6-L)))&63
  return ((3083*L)>>6)+LOG[i]
def bits(v,n): return [(v>>k)&1 for k in range(n)]
def uwsym(uw,k): return (1-2*((uw>>(2*k))&1), 1-2*((uw>>(2*k+1))&1))
def search(ri,rq,w,uw,T):
  C=4*w+1; M=[];E=[];CS=[]
  for p in range(C):
    m=0;e=0;cs=[]
    for s in range(4):
      ci=cq=0
      for k in range(16*s,16*s+16):
        ui,uq=uwsym(uw,k); a,b=ri[p+2*k],rq[p+2*k]
        ci+=a*ui+b*uq; cq+=b*ui-a*uq; e+=a*a+b*b
      m+=ci*ci+cq*cq; cs.append((ci,cq))
    M.append(m);E.append(e);CS.append(cs)
  best=max(range(C),key=lambda p:(M[p],-p))
  det=int(16*M[best]>=T*E[best])
  metric=-2048 if M[best]==0 else sat(D(M[best])-D(16*E[best]),12)
  mu=0
  if 0<best<C-1:
    N=M[best+1]-M[best-1]; Q=2*M[best]-M[best-1]-M[best+1]
    mu=MU[min(32,(64*abs(N)+Q)//(2*Q))]; mu=-mu if N<0 else mu
  elif w>0 and M[best]>0:
    inner=M[1] if best==0 else M[best-1]
    mu=EDGE[min(32,(64*inner+M[best])//(2*M[best]))]; mu=-mu if best>0 else mu
  timing=16*(best-2*w)+mu; t0=16*(32-2*w+best)+mu
  cs=CS[best]; X=Y=0
  for s in range(1,4):
    X+=cs[s][0]*cs[s-1][0]+cs[s][1]*cs[s-1][1]; Y+=cs[s][1]*cs[s-1][0]-cs[s][0]*cs[s-1][1]
  F,_,_=cordic(X,Y,True)
  a3,m3,h3=cordic(cs[3][0],cs[3][1],True)
  P64=(16*a3+((17*F)>>1))%(1<<20)
  if m3==0: g,e=128,0
  else:
    L=m3.bit_length()-1; g=(m3>>(L-7)) if L>=7 else (m3<<(7-L)); e=L-7+h3
  return [det,metric,timing,F,P64,t0,(G[g-128]*PULSE[abs(mu)]+512)>>10,8+e,best,M[best],E[best]]
def track(x_i,x_q,w,t0,gain,s,P,F,pilot,kp,ki,stored):
  f=t0%16; first=32-2*w; zs=[]; pil=0; Ai=Aq=0; S=Q2=0
  for k in range(64,960):
    n=(t0>>4)+2*k; j=n-first
    if j+2>=stored: break
    y=[]
    for x in (x_i,x_q):
      v=(sum(TAPS[f][t]*x[j-1+t] for t in range(4))+128)>>8
      y.append(sat((v*gain+(1<<(s-1)))>>s,12))
    i=((P+512)>>10)%1024; c,t=COS[i],SIN[i]
    zi=sat((y[0]*c+y[1]*t+1024)>>11,12); zq=sat((y[1]*c-y[0]*t+1024)>>11,12)
    b=(k-64)%64
    if b<8:
      pi_,pq=1-2*((pilot>>(2*b))&1),1-2*((pilot>>(2*b+1))&1)
      Ai+=zi*pi_+zq*pq; Aq+=zq*pi_-zi*pq; Q2+=zi*zi+zq*zq; pil+=1
    else: zs.append((zi,zq))
    if b==7:
      Ai=sat(Ai,16); Aq=sat(Aq,16); S+=Ai*Ai+Aq*Aq
      a,_,_=cordic(Ai,Aq,False)
      P=(P+F+((16*a)>>kp))%(1<<20); F=sat(F+((16*a)>>ki),18); Ai=Aq=0
    else: P=(P+F)%(1<<20)
  es=0
  if pil==112:
    sig=S-2*Q2; noi=16*Q2-S
    es=-2048 if sig<=0 else (2047 if noi<=0 else sat(D(sig)-D(noi),12))
  return zs,es
def points(entry):
  mod=entry&3; r1=(entry>>7)&1023; r2=(entry>>17)&1023
  if mod==1:
    ang={0:45,1:0,2:180,3:225,4:90,5:315,6:135,7:270}
    cs={0:(512,0),45:(362,362),90:(0,512),135:(-362,362),180:(-512,0),225:(-362,-362),270:(0,-512),315:(362,-362)}
    return 3,[cs[ang[l]] for l in range(8)]
  if mod==2:
    R=lambda v:(v+8192)>>14
    q={0:(R(11585*r2),R(11585*r2)),1:(R(15826*r2),R(4240*r2)),2:(R(4240*r2),R(15826*r2)),3:(R(11585*r1),R(11585*r1))}
    pts=[]
    for l in range(16):
      b0,b1,b2,b3=(l>>3)&1,(l>>2)&1,(l>>1)&1,l&1
      a,b=q[b0*2+b1]; pts.append((-a if b2 else a, -b if b3 else b))
    return 4,pts
  return 2,[(362*(1-2*((l>>1)&1)),362*(1-2*(l&1))) for l in range(4)]
def demap(zi,zq,entry):
  nb,pts=points(entry); sh=(entry>>2)&31; out=0
  for b in range(nb):
    d=[(zi-p[0])**2+(zq-p[1])**2 for p in pts]
    m1=min(d[l] for l in range(len(pts)) if (l>>(nb-1-b))&1); m0=min(d[l] for l in range(len(pts)) if not (l>>(nb-1-b))&1)
    llr=max(-127,min(127,(m1-m0)>>sh)); out|=(llr&255)<<(8*b)
  return out
lines=open(sys.argv[1]).read().split('\n'); i=0; bad=0; cases=0; det=0
while i+3<len(lines) and lines[i].startswith('T'):
  h=lines[i].split(); w=int(h[1]); uw=int(h[2],16); pilot=int(h[3],16); kp,ki,thr,stored,n=map(int,h[4:9]); entry=int(h[9],16)
  xs=list(map(int,lines[i+1].split())); x_i=xs[0::2]; x_q=xs[1::2]
  e=list(map(int,lines[i+2].split()[1:])); z=list(map(int,lines[i+3].split()[1:])); i+=4; cases+=1
  mine=search(x_i,x_q,w,uw,thr)
  if mine!=e: bad+=1; print("search differs",cases,mine,e); continue
  det+=mine[0]
  zs,es=track(x_i,x_q,w,mine[5],mine[6],mine[7],mine[4],mine[3],pilot,kp,ki,stored)
  if len(zs)!=z[0] or es!=z[1]: bad+=1; print("track differs",cases,len(zs),z[0],es,z[1]); continue
  for d,(zi,zq) in enumerate(zs):
    if (zi,zq,demap(zi,zq,entry))!=tuple(z[2+3*d:5+3*d]): bad+=1; print("symbol differs",cases,d,(zi,zq,demap(zi,zq,entry)),z[2+3*d:5+3*d]); break
print(cases,"cases",det,"detected",bad,"differ")
if cases==0 or bad:
  print("FAIL ref_dsp_check")
  sys.exit(1)
print("PASS ref_dsp_check")
