	.file	"sph_ref_fp.c"
	.text
	.type	host_round, @function
host_round:
.LFB5:
	.cfi_startproc
	movl	$1024, %eax
	cmpl	$2, %edi
	je	.L1
	movl	$2048, %eax
	cmpl	$3, %edi
	je	.L1
	cmpl	$1, %edi
	movl	$3072, %eax
	movl	$0, %edx
	cmovne	%edx, %eax
.L1:
	ret
	.cfi_endproc
.LFE5:
	.size	host_round, .-host_round
	.type	split_bits, @function
split_bits:
.LFB9:
	.cfi_startproc
	movq	%rdi, %rax
	testl	%edx, %edx
	je	.L7
	movq	%rsi, %rcx
	shrq	$52, %rcx
	movq	%rsi, %rdi
	shrq	$63, %rdi
	movabsq	$4503599627370495, %rdx
	andq	%rdx, %rsi
	movl	$-1074, %edx
	andl	$2047, %ecx
	je	.L8
	btsq	$52, %rsi
	leal	-1075(%rcx), %edx
.L8:
	movl	%edi, (%rax)
	movq	%rsi, 8(%rax)
	movl	%edx, 16(%rax)
	ret
.L7:
	movq	%rsi, %rcx
	shrq	$23, %rcx
	movl	%esi, %edi
	shrl	$31, %edi
	andl	$8388607, %esi
	movl	$-149, %edx
	andl	$255, %ecx
	je	.L8
	orq	$8388608, %rsi
	leal	-150(%rcx), %edx
	jmp	.L8
	.cfi_endproc
.LFE9:
	.size	split_bits, .-split_bits
	.type	is_nan, @function
is_nan:
.LFB10:
	.cfi_startproc
	testl	%esi, %esi
	jne	.L16
	movq	%rdi, %rdx
	shrq	$23, %rdx
	movl	%esi, %eax
	cmpb	$-1, %dl
	je	.L17
.L11:
	ret
.L16:
	movq	%rdi, %rdx
	shrq	$52, %rdx
	andl	$2047, %edx
	movl	$0, %eax
	cmpq	$2047, %rdx
	jne	.L11
	salq	$12, %rdi
	setne	%al
	movzbl	%al, %eax
	ret
.L17:
	testl	$8388607, %edi
	setne	%al
	movzbl	%al, %eax
	jmp	.L11
	.cfi_endproc
.LFE10:
	.size	is_nan, .-is_nan
	.type	is_snan, @function
is_snan:
.LFB11:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movq	%rdi, %rbx
	testl	%esi, %esi
	jne	.L22
	movl	$0, %esi
	call	is_nan
	testl	%eax, %eax
	je	.L18
	shrq	$22, %rbx
	xorq	$1, %rbx
	movl	%ebx, %eax
	andl	$1, %eax
.L18:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 8
	ret
.L22:
	.cfi_restore_state
	movl	$1, %esi
	call	is_nan
	testl	%eax, %eax
	je	.L18
	shrq	$51, %rbx
	xorq	$1, %rbx
	movl	%ebx, %eax
	andl	$1, %eax
	jmp	.L18
	.cfi_endproc
.LFE11:
	.size	is_snan, .-is_snan
	.type	host_flags, @function
host_flags:
.LFB4:
	.cfi_startproc
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	movl	$61, %edi
	call	fetestexcept@PLT
	movl	%eax, %edx
	andl	$1, %eax
	sall	$4, %eax
	movl	%eax, %ecx
	orl	$8, %ecx
	testb	$4, %dl
	cmovne	%ecx, %eax
	movl	%eax, %ecx
	orl	$4, %ecx
	testb	$8, %dl
	cmovne	%ecx, %eax
	movl	%eax, %ecx
	orl	$1, %ecx
	testb	$32, %dl
	cmovne	%ecx, %eax
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE4:
	.size	host_flags, .-host_flags
	.type	big_add, @function
big_add:
.LFB14:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$528, %rsp
	.cfi_def_cfa_offset 552
	movq	%rdi, %r9
	movq	%rsi, %rbx
	movq	%rdx, %r11
	movl	%ecx, %esi
	movl	%r8d, %edi
	leal	2331(%r8), %r10d
	addl	$2300, %edi
	movl	%edi, %edx
	cmovns	%edi, %r10d
	sarl	$5, %r10d
	movl	%edi, %eax
	sarl	$31, %eax
	shrl	$27, %eax
	leal	(%rdi,%rax), %r8d
	andl	$31, %r8d
	subl	%eax, %r8d
	leaq	-88(%rsp), %rbp
	movl	$75, %ecx
	movl	$0, %eax
	movq	%rbp, %rdi
	rep stosq
	movl	%ebx, -120(%rsp)
	shrq	$32, %rbx
	movl	%ebx, -116(%rsp)
	movl	%r11d, -112(%rsp)
	shrq	$32, %r11
	movl	%r11d, -108(%rsp)
	movl	$0, -104(%rsp)
	cmpl	$4799, %edx
	jg	.L29
	movslq	%r10d, %rax
	leaq	-88(%rsp,%rax,4), %r11
	movl	$0, %eax
	movl	%edx, %edi
	andl	$31, %edi
	movl	$0, %ebp
	movl	$32, %ebx
	subl	%r8d, %ebx
	jmp	.L33
.L37:
	movl	%ebp, %r8d
.L30:
	movl	-120(%rsp,%rax,4), %edx
	movl	%edi, %ecx
	sall	%cl, %edx
	orl	%r8d, %edx
	movl	%edx, (%r11,%rax,4)
	cmpq	$4, %rax
	je	.L29
	addq	$1, %rax
	leal	(%r10,%rax), %edx
	cmpl	$149, %edx
	jg	.L29
.L33:
	testl	%eax, %eax
	jle	.L37
	testl	%edi, %edi
	je	.L37
	movl	-124(%rsp,%rax,4), %r8d
	movl	%ebx, %ecx
	shrl	%cl, %r8d
	jmp	.L30
.L29:
	movl	$0, %edx
	movl	$0, %eax
	leaq	-88(%rsp), %rdi
	jmp	.L32
.L34:
	movl	(%rdi,%rdx,4), %ecx
.L36:
	addq	%rcx, %rax
	movl	(%r9,%rdx,4), %ecx
	addq	%rcx, %rax
	movl	%eax, (%r9,%rdx,4)
	shrq	$32, %rax
	addq	$1, %rdx
	cmpq	$150, %rdx
	je	.L41
.L32:
	testl	%esi, %esi
	je	.L34
	movl	(%rdi,%rdx,4), %ecx
	notl	%ecx
	cmpl	$1, %edx
	adcq	$0, %rax
	jmp	.L36
.L41:
	addq	$528, %rsp
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE14:
	.size	big_add, .-big_add
	.type	is_tie, @function
is_tie:
.LFB16:
	.cfi_startproc
	pushq	%r14
	.cfi_def_cfa_offset 16
	.cfi_offset 14, -16
	pushq	%r13
	.cfi_def_cfa_offset 24
	.cfi_offset 13, -24
	pushq	%r12
	.cfi_def_cfa_offset 32
	.cfi_offset 12, -32
	pushq	%rbp
	.cfi_def_cfa_offset 40
	.cfi_offset 6, -40
	pushq	%rbx
	.cfi_def_cfa_offset 48
	.cfi_offset 3, -48
	subq	$736, %rsp
	.cfi_def_cfa_offset 784
	movq	%rdi, %rax
	movq	%rsi, %r14
	movq	%rdx, %r13
	movl	%ecx, %ebp
	movq	%r8, %r12
	movl	%r9d, %ebx
	leaq	96(%rsp), %rdi
	movl	%r9d, %edx
	movq	%rax, %rsi
	call	split_bits
	leaq	64(%rsp), %rdi
	movl	%ebx, %edx
	movq	%r14, %rsi
	call	split_bits
	leaq	32(%rsp), %rdi
	movl	%ebx, %edx
	movq	%r13, %rsi
	call	split_bits
	movq	%rsp, %rdi
	movl	%ebx, %edx
	movq	%r12, %rsi
	call	split_bits
	leaq	128(%rsp), %rbx
	movl	$75, %ecx
	movl	$0, %eax
	movq	%rbx, %rdi
	rep stosq
	movq	72(%rsp), %rdi
	movq	104(%rsp), %r8
	movl	%r8d, %eax
	shrq	$32, %r8
	movl	%edi, %edx
	shrq	$32, %rdi
	movq	%rax, %rsi
	imulq	%rdx, %rsi
	imulq	%rdi, %rax
	imulq	%r8, %rdx
	movq	%rsi, %rcx
	shrq	$32, %rcx
	movl	%eax, %r9d
	addq	%r9, %rcx
	movl	%edx, %r9d
	addq	%r9, %rcx
	shrq	$32, %rax
	shrq	$32, %rdx
	addq	%rax, %rdx
	movq	%r8, %rax
	imulq	%rdi, %rax
	addq	%rax, %rdx
	movq	%rcx, %rax
	shrq	$32, %rax
	addq	%rax, %rdx
	movl	%esi, %esi
	salq	$32, %rcx
	orq	%rcx, %rsi
	movl	80(%rsp), %r8d
	addl	112(%rsp), %r8d
	movl	%ebp, %ecx
	movq	%rbx, %rdi
	call	big_add
	movl	48(%rsp), %r8d
	movl	32(%rsp), %ecx
	movl	$0, %edx
	movq	40(%rsp), %rsi
	movq	%rbx, %rdi
	call	big_add
	cmpl	$0, (%rsp)
	sete	%cl
	movzbl	%cl, %ecx
	movq	8(%rsp), %rax
	leaq	1(%rax,%rax), %rsi
	movl	16(%rsp), %eax
	leal	-1(%rax), %r8d
	movl	$0, %edx
	movq	%rbx, %rdi
	call	big_add
	movq	%rbx, %rdi
	leaq	728(%rsp), %rax
.L44:
	cmpl	$0, (%rdi)
	jne	.L45
	addq	$4, %rdi
	cmpq	%rdi, %rax
	jne	.L44
	movl	$1, %eax
	jmp	.L42
.L45:
	movl	$0, %eax
.L42:
	addq	$736, %rsp
	.cfi_def_cfa_offset 48
	popq	%rbx
	.cfi_def_cfa_offset 40
	popq	%rbp
	.cfi_def_cfa_offset 32
	popq	%r12
	.cfi_def_cfa_offset 24
	popq	%r13
	.cfi_def_cfa_offset 16
	popq	%r14
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE16:
	.size	is_tie, .-is_tie
	.type	host_fma, @function
host_fma:
.LFB18:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$72, %rsp
	.cfi_def_cfa_offset 128
	movq	%rdi, %rbp
	movq	%rsi, %rbx
	movq	%rdx, 8(%rsp)
	movl	%ecx, %r13d
	movl	%r8d, %r14d
	movl	%r9d, %r15d
	call	fegetround@PLT
	movl	%eax, %r12d
	movl	$61, %edi
	call	feclearexcept@PLT
	movl	%r15d, %edi
	call	fesetround@PLT
	testl	%r14d, %r14d
	je	.L49
	movq	%rbp, 32(%rsp)
	movq	%rbx, 40(%rsp)
	movsd	8(%rsp), %xmm0
	movsd	%xmm0, 48(%rsp)
	testl	%r13d, %r13d
	je	.L50
	movsd	48(%rsp), %xmm2
	movsd	40(%rsp), %xmm0
	movsd	32(%rsp), %xmm1
	call	fma@PLT
.L51:
	movsd	%xmm0, 56(%rsp)
	movq	56(%rsp), %rbp
.L52:
	call	host_flags
	movl	%eax, %ebx
	movl	$16, %edi
	call	fetestexcept@PLT
	movl	%eax, %edx
	movl	%ebx, %eax
	orl	$2, %eax
	testl	%edx, %edx
	cmovne	%eax, %ebx
	movq	128(%rsp), %rax
	movl	%ebx, (%rax)
	movl	%r12d, %edi
	call	fesetround@PLT
	movl	$61, %edi
	call	feclearexcept@PLT
	movq	%rbp, %rax
	addq	$72, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L50:
	.cfi_restore_state
	movsd	32(%rsp), %xmm0
	movsd	40(%rsp), %xmm1
	mulsd	%xmm1, %xmm0
	jmp	.L51
.L49:
	movl	%ebp, 16(%rsp)
	movl	%ebx, 20(%rsp)
	movl	8(%rsp), %eax
	movl	%eax, 24(%rsp)
	testl	%r13d, %r13d
	je	.L53
	movss	24(%rsp), %xmm2
	movss	20(%rsp), %xmm0
	movss	16(%rsp), %xmm1
	call	fmaf@PLT
.L54:
	movss	%xmm0, 28(%rsp)
	movss	28(%rsp), %xmm0
	movd	%xmm0, %ebp
	jmp	.L52
.L53:
	movss	16(%rsp), %xmm0
	movss	20(%rsp), %xmm1
	mulss	%xmm1, %xmm0
	jmp	.L54
	.cfi_endproc
.LFE18:
	.size	host_fma, .-host_fma
	.globl	sph_ref_fp_addsub
	.type	sph_ref_fp_addsub, @function
sph_ref_fp_addsub:
.LFB8:
	.cfi_startproc
	pushq	%r14
	.cfi_def_cfa_offset 16
	.cfi_offset 14, -16
	pushq	%r13
	.cfi_def_cfa_offset 24
	.cfi_offset 13, -24
	pushq	%r12
	.cfi_def_cfa_offset 32
	.cfi_offset 12, -32
	pushq	%rbp
	.cfi_def_cfa_offset 40
	.cfi_offset 6, -40
	pushq	%rbx
	.cfi_def_cfa_offset 48
	.cfi_offset 3, -48
	subq	$96, %rsp
	.cfi_def_cfa_offset 144
	movq	%rsi, %rax
	movl	%r8d, %ebx
	movq	%r9, %rbp
	testl	%ecx, %ecx
	je	.L58
	testl	%edx, %edx
	je	.L59
	btcq	$63, %rax
.L59:
	movq	%rdi, 32(%rsp)
	movq	%rax, 40(%rsp)
	call	fegetround@PLT
	movl	%eax, %r13d
	movl	$61, %edi
	call	feclearexcept@PLT
	movl	%ebx, %edi
	call	host_round
	movl	%eax, %edi
	call	fesetround@PLT
	movsd	32(%rsp), %xmm0
	movsd	40(%rsp), %xmm1
	addsd	%xmm1, %xmm0
	movsd	%xmm0, 48(%rsp)
	call	host_flags
	movl	%eax, 0(%rbp)
	movl	$0, %edi
	call	fesetround@PLT
	movq	48(%rsp), %r14
	movq	%r14, %r12
	shrq	$52, %r12
	andl	$2047, %r12d
	cmpl	$4, %ebx
	jne	.L60
	cmpq	$2047, %r12
	je	.L60
	movq	%r14, %rax
	addq	%rax, %rax
	je	.L61
	leaq	1(%r14), %rax
	movq	%rax, 80(%rsp)
	movsd	80(%rsp), %xmm0
	movsd	48(%rsp), %xmm1
	subsd	%xmm1, %xmm0
	movsd	%xmm0, 88(%rsp)
	movsd	48(%rsp), %xmm0
	movsd	40(%rsp), %xmm1
	subsd	%xmm1, %xmm0
	movsd	%xmm0, 56(%rsp)
	movsd	48(%rsp), %xmm0
	movsd	56(%rsp), %xmm1
	subsd	%xmm1, %xmm0
	movsd	%xmm0, 64(%rsp)
	movsd	32(%rsp), %xmm0
	movsd	56(%rsp), %xmm3
	movsd	40(%rsp), %xmm1
	movsd	64(%rsp), %xmm2
	subsd	%xmm3, %xmm0
	subsd	%xmm2, %xmm1
	addsd	%xmm1, %xmm0
	movsd	%xmm0, 72(%rsp)
	movsd	72(%rsp), %xmm0
	pxor	%xmm1, %xmm1
	ucomisd	%xmm1, %xmm0
	jp	.L79
	jne	.L79
.L61:
	movl	%r13d, %edi
	call	fesetround@PLT
	testq	%r12, %r12
	jne	.L57
.L75:
	movl	0(%rbp), %eax
	testb	$1, %al
	je	.L57
	orl	$2, %eax
	movl	%eax, 0(%rbp)
	jmp	.L57
.L79:
	movsd	72(%rsp), %xmm0
	movsd	72(%rsp), %xmm2
	movsd	88(%rsp), %xmm1
	addsd	%xmm2, %xmm0
	ucomisd	%xmm1, %xmm0
	jp	.L61
	jne	.L61
	movq	%rax, %r14
.L60:
	movl	%r13d, %edi
	call	fesetround@PLT
	movq	%r14, %rax
	shrq	$52, %rax
	andl	$2047, %eax
	je	.L75
	cmpq	$2047, %rax
	jne	.L57
	movq	%r14, %rax
	salq	$12, %rax
	movabsq	$9221120237041090560, %rax
	cmovne	%rax, %r14
	jmp	.L57
.L58:
	leal	-2147483648(%rsi), %ecx
	testl	%edx, %edx
	movl	%edi, (%rsp)
	cmovne	%ecx, %eax
	movl	%eax, 4(%rsp)
	call	fegetround@PLT
	movl	%eax, %r13d
	movl	$61, %edi
	call	feclearexcept@PLT
	movl	%ebx, %edi
	call	host_round
	movl	%eax, %edi
	call	fesetround@PLT
	movss	(%rsp), %xmm0
	movss	4(%rsp), %xmm1
	addss	%xmm1, %xmm0
	movss	%xmm0, 8(%rsp)
	call	host_flags
	movl	%eax, 0(%rbp)
	movl	$0, %edi
	call	fesetround@PLT
	movl	8(%rsp), %r14d
	movl	%r14d, %r12d
	shrl	$23, %r12d
	movzbl	%r12b, %r12d
	cmpl	$4, %ebx
	jne	.L68
	cmpl	$255, %r12d
	je	.L68
	movl	%r14d, %eax
	addl	%eax, %eax
	je	.L69
	leal	1(%r14), %eax
	movl	%eax, 24(%rsp)
	movss	24(%rsp), %xmm0
	movss	8(%rsp), %xmm1
	subss	%xmm1, %xmm0
	movss	%xmm0, 28(%rsp)
	movss	8(%rsp), %xmm0
	movss	4(%rsp), %xmm1
	subss	%xmm1, %xmm0
	movss	%xmm0, 12(%rsp)
	movss	8(%rsp), %xmm0
	movss	12(%rsp), %xmm1
	subss	%xmm1, %xmm0
	movss	%xmm0, 16(%rsp)
	movss	(%rsp), %xmm0
	movss	12(%rsp), %xmm3
	movss	4(%rsp), %xmm1
	movss	16(%rsp), %xmm2
	subss	%xmm3, %xmm0
	subss	%xmm2, %xmm1
	addss	%xmm1, %xmm0
	movss	%xmm0, 20(%rsp)
	movss	20(%rsp), %xmm0
	pxor	%xmm1, %xmm1
	ucomiss	%xmm1, %xmm0
	jp	.L81
	jne	.L81
.L69:
	movl	%r13d, %edi
	call	fesetround@PLT
	testl	%r12d, %r12d
	jne	.L74
.L76:
	movl	0(%rbp), %eax
	testb	$1, %al
	je	.L74
	orl	$2, %eax
	movl	%eax, 0(%rbp)
	jmp	.L74
.L81:
	movss	20(%rsp), %xmm0
	movss	20(%rsp), %xmm2
	movss	28(%rsp), %xmm1
	addss	%xmm2, %xmm0
	ucomiss	%xmm1, %xmm0
	jp	.L69
	jne	.L69
	movl	%eax, %r14d
.L68:
	movl	%r13d, %edi
	call	fesetround@PLT
	movl	%r14d, %eax
	shrl	$23, %eax
	andl	$255, %eax
	je	.L76
	cmpl	$255, %eax
	jne	.L74
	movl	%r14d, %eax
	sall	$9, %eax
	movl	$2143289344, %eax
	cmovne	%eax, %r14d
.L74:
	movl	%r14d, %r14d
.L57:
	movq	%r14, %rax
	addq	$96, %rsp
	.cfi_def_cfa_offset 48
	popq	%rbx
	.cfi_def_cfa_offset 40
	popq	%rbp
	.cfi_def_cfa_offset 32
	popq	%r12
	.cfi_def_cfa_offset 24
	popq	%r13
	.cfi_def_cfa_offset 16
	popq	%r14
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE8:
	.size	sph_ref_fp_addsub, .-sph_ref_fp_addsub
	.globl	sph_ref_fp_fma
	.type	sph_ref_fp_fma, @function
sph_ref_fp_fma:
.LFB20:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$40, %rsp
	.cfi_def_cfa_offset 96
	movl	%r9d, %r14d
	movl	96(%rsp), %r12d
	testl	%r12d, %r12d
	movl	$2147483648, %eax
	movabsq	$-9223372036854775808, %r9
	cmovne	%r9, %rax
	movl	$4294967295, %ebp
	movq	$-1, %r9
	cmovne	%r9, %rbp
	andq	%rbp, %rdi
	movq	%rdi, %rbx
	andq	%rbp, %rdx
	movq	%rdx, %r13
	movq	%rdi, %rdx
	xorq	%rax, %rdx
	testl	%ecx, %ecx
	cmovne	%rdx, %rbx
	movq	%r13, %rdx
	xorq	%rax, %rdx
	testl	%r8d, %r8d
	cmovne	%rdx, %r13
	andq	%rsi, %rbp
	testl	%r12d, %r12d
	jne	.L88
	movq	%rbp, %rdx
	xorq	%rbx, %rdx
	testq	%rax, %rdx
	setne	%al
	movzbl	%al, %eax
	movl	%eax, 12(%rsp)
	movq	%rbx, %rax
	andl	$2147483647, %eax
	cmpq	$2139095040, %rax
	je	.L106
	movq	$2143289344, (%rsp)
.L91:
	movl	$0, %r15d
	testl	$2147483647, %ebx
	jne	.L93
	movq	%rbp, %rax
	andl	$2147483647, %eax
	cmpq	$2139095040, %rax
	sete	%r15b
	movzbl	%r15b, %r15d
.L93:
	movl	%r12d, %esi
	movq	%rbx, %rdi
	call	is_nan
	testl	%eax, %eax
	jne	.L96
	movl	%r12d, %esi
	movq	%rbp, %rdi
	call	is_nan
	testl	%eax, %eax
	jne	.L96
	testl	%r14d, %r14d
	je	.L97
	movl	%r12d, %esi
	movq	%r13, %rdi
	call	is_nan
	testl	%eax, %eax
	jne	.L96
.L97:
	testl	%r15d, %r15d
	je	.L100
	movq	112(%rsp), %rax
	movl	$16, (%rax)
	movq	(%rsp), %r15
	jmp	.L84
.L104:
	movq	%rbp, %rax
	addq	%rax, %rax
	sete	%r15b
	movzbl	%r15b, %r15d
	movabsq	$9221120237041090560, %rax
	movq	%rax, (%rsp)
	jmp	.L90
.L106:
	testl	$2147483647, %ebp
	sete	%r15b
	movzbl	%r15b, %r15d
	movq	$2143289344, (%rsp)
.L90:
	testl	%r15d, %r15d
	jne	.L93
	testl	%r12d, %r12d
	je	.L91
	jmp	.L105
.L96:
	movl	%r12d, %esi
	movq	%rbx, %rdi
	call	is_snan
	testl	%eax, %eax
	jne	.L110
	movl	%r12d, %esi
	movq	%rbp, %rdi
	call	is_snan
	testl	%eax, %eax
	jne	.L111
	testl	%r14d, %r14d
	je	.L98
	movl	%r12d, %esi
	movq	%r13, %rdi
	call	is_snan
	testl	%eax, %eax
	setne	%r14b
	movzbl	%r14b, %r14d
	jmp	.L98
.L110:
	movl	$1, %r14d
.L98:
	orl	%r15d, %r14d
	setne	%al
	movzbl	%al, %eax
	sall	$4, %eax
	movq	112(%rsp), %rcx
	movl	%eax, (%rcx)
	movq	(%rsp), %r15
.L84:
	movq	%r15, %rax
	addq	$40, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L111:
	.cfi_restore_state
	movl	$1, %r14d
	jmp	.L98
.L100:
	movl	104(%rsp), %edi
	call	host_round
	movl	%eax, %r9d
	subq	$8, %rsp
	.cfi_def_cfa_offset 104
	pushq	120(%rsp)
	.cfi_def_cfa_offset 112
	movl	%r12d, %r8d
	movl	%r14d, %ecx
	movq	%r13, %rdx
	movq	%rbp, %rsi
	movq	%rbx, %rdi
	call	host_fma
	movq	%rax, %r15
	movl	%r12d, %esi
	movq	%rax, %rdi
	call	is_nan
	addq	$16, %rsp
	.cfi_def_cfa_offset 96
	testl	%eax, %eax
	jne	.L112
	cmpl	$4, 104(%rsp)
	jne	.L84
	movq	112(%rsp), %rax
	testb	$1, (%rax)
	je	.L84
	testl	%r12d, %r12d
	jne	.L117
	movq	%r15, %rax
	andl	$2147483647, %eax
	cmpq	$2139095040, %rax
	sete	%al
	movzbl	%al, %eax
.L102:
	testl	%eax, %eax
	jne	.L84
	subq	$8, %rsp
	.cfi_def_cfa_offset 104
	leaq	36(%rsp), %rax
	pushq	%rax
	.cfi_def_cfa_offset 112
	movl	$3072, %r9d
	movl	%r12d, %r8d
	movl	%r14d, %ecx
	movq	%r13, %rdx
	movq	%rbp, %rsi
	movq	%rbx, %rdi
	call	host_fma
	movq	%rax, %r8
	addq	$16, %rsp
	.cfi_def_cfa_offset 96
	cmpq	%rax, %r15
	jne	.L84
	testl	%r14d, %r14d
	movl	$0, %eax
	cmove	%rax, %r13
	movl	%r12d, %r9d
	movl	12(%rsp), %ecx
	movq	%r13, %rdx
	movq	%rbp, %rsi
	movq	%rbx, %rdi